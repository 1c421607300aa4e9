#include "lh_cmodel_map.h"

#define LH_MAP_BANK_BITS 2
#define LH_MAP_COL_BITS 7
#define LH_MAP_ROW_MIN 12
#define LH_MAP_ROW_MAX 16
#define LH_MAP_COL_LOW_MAX 4
#define LH_MAP_COL_LOW_RESET 3

static lh_map_cfg_t dpi_cfg;

static unsigned parity16(unsigned value)
{
  value &= 0xFFFFu;
  value ^= value >> 8;
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return value & 1u;
}

static unsigned sub_bits(const lh_map_cfg_t *cfg)
{
  return cfg->reduced ? 0u : 1u;
}

static unsigned bg_bits(const lh_map_cfg_t *cfg)
{
  return cfg->reduced ? 1u : 3u;
}

static unsigned rank_bits(const lh_map_cfg_t *cfg)
{
  return cfg->two_ranks ? 1u : 0u;
}

static unsigned hash_bit(const lh_map_cfg_t *cfg, int mask, unsigned row)
{
  return parity16(row & cfg->mask[mask]);
}

void lh_map_cfg_reset(lh_map_cfg_t *cfg, int reduced)
{
  int i;

  cfg->reduced = reduced;
  cfg->row_bits = LH_MAP_ROW_MAX;
  cfg->two_ranks = reduced ? 0u : 1u;
  cfg->col_low = LH_MAP_COL_LOW_RESET;
  for (i = 0; i < LH_MAP_MASKS; i++)
    cfg->mask[i] = 0;
}

void lh_map_cfg_from_regs(lh_map_cfg_t *cfg, int reduced, uint32_t map_cfg,
                          uint32_t xor0, uint32_t xor1, uint32_t xor2,
                          uint32_t xor3)
{
  cfg->reduced = reduced;
  cfg->row_bits = map_cfg & 0x1Fu;
  cfg->two_ranks = (map_cfg >> 8) & 1u;
  cfg->col_low = (map_cfg >> 12) & 7u;
  cfg->mask[LH_MAP_MASK_SUB] = (uint16_t)xor0;
  cfg->mask[LH_MAP_MASK_RANK] = (uint16_t)(xor0 >> 16);
  cfg->mask[LH_MAP_MASK_BG0] = (uint16_t)xor1;
  cfg->mask[LH_MAP_MASK_BG1] = (uint16_t)(xor1 >> 16);
  cfg->mask[LH_MAP_MASK_BG2] = (uint16_t)xor2;
  cfg->mask[LH_MAP_MASK_BANK0] = (uint16_t)(xor2 >> 16);
  cfg->mask[LH_MAP_MASK_BANK1] = (uint16_t)xor3;
}

int lh_map_cfg_valid(const lh_map_cfg_t *cfg)
{
  int i;

  if (cfg->row_bits < LH_MAP_ROW_MIN || cfg->row_bits > LH_MAP_ROW_MAX)
    return 0;
  if (cfg->col_low > LH_MAP_COL_LOW_MAX)
    return 0;
  if (cfg->reduced && cfg->two_ranks)
    return 0;
  for (i = 0; i < LH_MAP_MASKS; i++)
    if ((cfg->mask[i] >> cfg->row_bits) != 0)
      return 0;
  if (!cfg->two_ranks && cfg->mask[LH_MAP_MASK_RANK] != 0)
    return 0;

  /* the reduced build has no sub bit and one bank group bit */
  if (cfg->reduced && (cfg->mask[LH_MAP_MASK_SUB] != 0 ||
                       cfg->mask[LH_MAP_MASK_BG1] != 0 ||
                       cfg->mask[LH_MAP_MASK_BG2] != 0))
    return 0;
  return 1;
}

uint64_t lh_map_capacity(const lh_map_cfg_t *cfg)
{
  unsigned width = sub_bits(cfg) + bg_bits(cfg) + LH_MAP_BANK_BITS +
                   LH_MAP_COL_BITS + rank_bits(cfg) + cfg->row_bits;

  return (uint64_t)1 << width;
}

void lh_map_decode(const lh_map_cfg_t *cfg, uint64_t line, lh_map_loc_t *loc)
{
  unsigned pos = 0;
  unsigned base_sub = 0;
  unsigned base_bg;
  unsigned base_bank;
  unsigned base_rank = 0;
  unsigned col_low;
  unsigned col_high;
  unsigned i;

  line &= ((uint64_t)1 << 34) - 1;
  loc->decerr = line >= lh_map_capacity(cfg);

  /* base fields, lowest first */
  if (!cfg->reduced) {
    base_sub = (unsigned)line & 1u;
    pos = 1;
  }
  base_bg = (unsigned)(line >> pos) & ((1u << bg_bits(cfg)) - 1u);
  pos += bg_bits(cfg);
  col_low = (unsigned)(line >> pos) & ((1u << cfg->col_low) - 1u);
  pos += cfg->col_low;
  base_bank = (unsigned)(line >> pos) & 3u;
  pos += LH_MAP_BANK_BITS;
  col_high = (unsigned)(line >> pos) & ((1u << (LH_MAP_COL_BITS - cfg->col_low)) - 1u);
  pos += LH_MAP_COL_BITS - cfg->col_low;
  loc->col = (col_high << cfg->col_low) | col_low;
  if (cfg->two_ranks) {
    base_rank = (unsigned)(line >> pos) & 1u;
    pos += 1;
  }
  loc->row = (unsigned)(line >> pos) & ((1u << cfg->row_bits) - 1u);
  loc->subbank = cfg->row_bits >= 2 ? (loc->row >> (cfg->row_bits - 2)) & 3u : 0u;

  /* row parity hash */
  loc->sub = cfg->reduced ? 0u : base_sub ^ hash_bit(cfg, LH_MAP_MASK_SUB, loc->row);
  loc->rank = cfg->two_ranks ? base_rank ^ hash_bit(cfg, LH_MAP_MASK_RANK, loc->row) : 0u;
  loc->bg = 0;
  for (i = 0; i < bg_bits(cfg); i++)
    loc->bg |= (((base_bg >> i) & 1u) ^
                hash_bit(cfg, LH_MAP_MASK_BG0 + (int)i, loc->row)) << i;
  loc->bank = 0;
  for (i = 0; i < LH_MAP_BANK_BITS; i++)
    loc->bank |= (((base_bank >> i) & 1u) ^
                  hash_bit(cfg, LH_MAP_MASK_BANK0 + (int)i, loc->row)) << i;
}

uint64_t lh_map_encode(const lh_map_cfg_t *cfg, const lh_map_loc_t *loc)
{
  uint64_t line = 0;
  unsigned pos = 0;
  unsigned row = loc->row & ((1u << cfg->row_bits) - 1u);
  unsigned bit;
  unsigned i;

  if (!cfg->reduced) {
    line |= (loc->sub ^ hash_bit(cfg, LH_MAP_MASK_SUB, row)) & 1u;
    pos = 1;
  }
  for (i = 0; i < bg_bits(cfg); i++) {
    bit = ((loc->bg >> i) & 1u) ^ hash_bit(cfg, LH_MAP_MASK_BG0 + (int)i, row);
    line |= (uint64_t)bit << pos++;
  }
  line |= (uint64_t)(loc->col & ((1u << cfg->col_low) - 1u)) << pos;
  pos += cfg->col_low;
  for (i = 0; i < LH_MAP_BANK_BITS; i++) {
    bit = ((loc->bank >> i) & 1u) ^ hash_bit(cfg, LH_MAP_MASK_BANK0 + (int)i, row);
    line |= (uint64_t)bit << pos++;
  }
  line |= (uint64_t)((loc->col & 0x7Fu) >> cfg->col_low) << pos;
  pos += LH_MAP_COL_BITS - cfg->col_low;
  if (cfg->two_ranks) {
    bit = (loc->rank & 1u) ^ hash_bit(cfg, LH_MAP_MASK_RANK, row);
    line |= (uint64_t)bit << pos++;
  }
  line |= (uint64_t)row << pos;
  return line;
}

/* decoded address record: col 6:0, row 22:7, sub-bank 24:23, bank 26:25,
   bank group 29:27, rank 30 */
uint32_t lh_map_pack(const lh_map_loc_t *loc)
{
  return (loc->col & 0x7Fu) | ((loc->row & 0xFFFFu) << 7) |
         ((loc->subbank & 3u) << 23) | ((loc->bank & 3u) << 25) |
         ((loc->bg & 7u) << 27) | ((loc->rank & 1u) << 30);
}

void lh_map_dpi_set_cfg(int reduced, int map_cfg, int xor0, int xor1,
                        int xor2, int xor3)
{
  lh_map_cfg_from_regs(&dpi_cfg, reduced, (uint32_t)map_cfg, (uint32_t)xor0,
                       (uint32_t)xor1, (uint32_t)xor2, (uint32_t)xor3);
}

int lh_map_dpi_valid(int reduced, int map_cfg, int xor0, int xor1, int xor2,
                     int xor3)
{
  lh_map_cfg_t cfg;

  lh_map_cfg_from_regs(&cfg, reduced, (uint32_t)map_cfg, (uint32_t)xor0,
                       (uint32_t)xor1, (uint32_t)xor2, (uint32_t)xor3);
  return lh_map_cfg_valid(&cfg);
}

long long lh_map_dpi_capacity(void)
{
  return (long long)lh_map_capacity(&dpi_cfg);
}

void lh_map_dpi_decode(long long line, int *sub, int *addr, int *decerr)
{
  lh_map_loc_t loc;

  lh_map_decode(&dpi_cfg, (uint64_t)line, &loc);
  *sub = (int)loc.sub;
  *addr = (int)lh_map_pack(&loc);
  *decerr = loc.decerr;
}

long long lh_map_dpi_encode(int sub, int addr)
{
  lh_map_loc_t loc;
  uint32_t record = (uint32_t)addr;

  loc.sub = (unsigned)sub & 1u;
  loc.col = record & 0x7Fu;
  loc.row = (record >> 7) & 0xFFFFu;
  loc.subbank = (record >> 23) & 3u;
  loc.bank = (record >> 25) & 3u;
  loc.bg = (record >> 27) & 7u;
  loc.rank = (record >> 30) & 1u;
  loc.decerr = 0;
  return (long long)lh_map_encode(&dpi_cfg, &loc);
}
