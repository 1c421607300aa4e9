#ifndef LH_CMODEL_MAP_H
#define LH_CMODEL_MAP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* xor mask index, in the order of the map registers and of cfg_xor */
enum {
  LH_MAP_MASK_SUB,
  LH_MAP_MASK_RANK,
  LH_MAP_MASK_BG0,
  LH_MAP_MASK_BG1,
  LH_MAP_MASK_BG2,
  LH_MAP_MASK_BANK0,
  LH_MAP_MASK_BANK1,
  LH_MAP_MASKS
};

typedef struct {
  int reduced;
  unsigned row_bits;
  unsigned two_ranks;
  unsigned col_low;
  uint16_t mask[LH_MAP_MASKS];
} lh_map_cfg_t;

typedef struct {
  unsigned sub;
  unsigned rank;
  unsigned bg;
  unsigned bank;
  unsigned row;
  unsigned col;
  unsigned subbank;
  int decerr;
} lh_map_loc_t;

void lh_map_cfg_reset(lh_map_cfg_t *cfg, int reduced);
void lh_map_cfg_from_regs(lh_map_cfg_t *cfg, int reduced, uint32_t map_cfg,
                          uint32_t xor0, uint32_t xor1, uint32_t xor2,
                          uint32_t xor3);
int lh_map_cfg_valid(const lh_map_cfg_t *cfg);
uint64_t lh_map_capacity(const lh_map_cfg_t *cfg);
void lh_map_decode(const lh_map_cfg_t *cfg, uint64_t line, lh_map_loc_t *loc);
uint64_t lh_map_encode(const lh_map_cfg_t *cfg, const lh_map_loc_t *loc);
uint32_t lh_map_pack(const lh_map_loc_t *loc);

/* dpi-c: one configuration at a time, set by register values */
void lh_map_dpi_set_cfg(int reduced, int map_cfg, int xor0, int xor1,
                        int xor2, int xor3);
int lh_map_dpi_valid(int reduced, int map_cfg, int xor0, int xor1, int xor2,
                     int xor3);
long long lh_map_dpi_capacity(void);
void lh_map_dpi_decode(long long line, int *sub, int *addr, int *decerr);
long long lh_map_dpi_encode(int sub, int addr);

#ifdef __cplusplus
}
#endif

#endif
