#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lh_cmodel_map.h"
#include "lh_cmodel_rh.h"
#include "lh_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SB_PORTS 4
#define SB_DELAY 8
#define SB_MESSAGES 20
#define SB_ROWS 65536
#define SB_PHASES 4
#define SB_MAP_REGS 5

/* row slot opcodes of the command word */
#define OP_NOP 0u
#define OP_ACT 1u
#define OP_PRE 2u
#define OP_PREAB 3u
#define OP_REFAB 4u
#define OP_REFSB 5u
#define OP_SRX 9u

typedef struct {
  unsigned radius;
  unsigned t;
  unsigned l;
  unsigned prob;
  uint32_t seed;
  unsigned refs;
  unsigned meter_ivl;
  unsigned budget;
} tracker_group_t;

/* queue entries beside the model's, for the mitigation bound */
typedef struct {
  int64_t trigger_cycle;
  int64_t bank_acts_at_trigger;
  int64_t refreshes_at_trigger;
  int busy_banks_max;
} entry_record_t;

typedef struct {
  int pending;
  int64_t trigger_cycle;
  int64_t victims;
  int64_t refreshes;
  int busy_banks_max;
} bound_check_t;

typedef struct {
  lh_rh_pipe_t pipe;
  lh_mit_t mit;
  entry_record_t record[LH_RH_BANKS][LH_RH_QUEUE];
  int64_t bank_mit_acts[LH_RH_BANKS];
  int64_t bank_refreshes[LH_RH_BANKS];
  bound_check_t bound[LH_RH_BANKS];
  int64_t last_pre[LH_RH_BANKS];
  int64_t refresh_sets[2];
  unsigned refsb_index[2];
  unsigned tick_at[SB_DELAY];
  int updated_valid[SB_DELAY];
  uint32_t updated_addr[SB_DELAY];
  int updated_mit[SB_DELAY];
  unsigned updated_port[SB_DELAY];
  unsigned run[SB_ROWS * 2];
} subch_t;

static struct {
  int reduced;
  int subchannels;
  int armed;
  int errors;
  int messages;
  int64_t reset_cycle;

  tracker_group_t shadow;
  tracker_group_t active;
  unsigned row_bits;
  int fgr;
  int fgr_shadow;
  int locked;
  int fail_closed;
  int refused;

  /* register effects that land two cycles after their write */
  int64_t apply_at;
  int apply_valid;
  int apply_clear;
  tracker_group_t apply_cfg;
  int64_t cfg_parity_at;
  int64_t word_parity_at[2];

  unsigned timing[64];
  unsigned timing_shadow[64];

  /* MAP_CFG to MAP_XOR3 */
  uint32_t map[SB_MAP_REGS];
  uint32_t map_shadow[SB_MAP_REGS];

  /* counters and interrupt bits */
  int64_t mit_count;
  int64_t mit_sample;
  int64_t mit_acts;
  int64_t to_heavy;
  int64_t heavy_windows;
  int64_t to_light;
  int64_t parity_errs;
  int64_t throttles;
  int64_t throttles_near_edge;
  unsigned irq;

  /* metering */
  int64_t meter_count;
  unsigned charge[SB_PORTS];
  unsigned throttled;
  unsigned throttle_interval;
  unsigned throttle_force;

  /* bound results */
  int64_t bound_checks;
  int64_t bound_worst_slack;
  int64_t bound_worst_elapsed;
  int64_t bound_worst_limit;

  /* escape runs of aggressors in sampled sub-banks */
  int phase;
  int64_t eligible[SB_PHASES];
  int64_t runs_mitigated[SB_PHASES];
  int64_t escapes[SB_PHASES];

  subch_t sub[2];
} sb;

static void sb_error(int64_t cycle, const char *text, int sub, unsigned bank, unsigned row,
                     long expected)
{
  sb.errors++;
  if (sb.messages++ < SB_MESSAGES)
    printf("ERROR rh scoreboard cycle %lld subchannel %d bank %u row %u: %s (expected %ld)\n",
           (long long)cycle, sub, bank, row, text, expected);
}

static tracker_group_t reset_group(void)
{
  tracker_group_t group;

  group.radius = 1;
  group.t = LH_RH_T_RESET;
  group.l = LH_RH_L_RESET;
  group.prob = LH_RH_PROB_DEFAULT;
  group.seed = 0x2545F491u;
  group.refs = 8192;
  group.meter_ivl = 0x10000;
  group.budget = 0;
  return group;
}

static int group_valid(const tracker_group_t *group)
{
  if (group->t < 32)
    return 0;
  return lh_rh_dpi_valid((int)group->t, (int)group->l, (int)group->radius, (int)group->prob,
                         (int)group->seed, (int)group->refs, (int)group->meter_ivl);
}

static lh_rh_cfg_t model_cfg(void)
{
  lh_rh_cfg_t cfg;

  cfg.row_bits = sb.row_bits;
  cfg.t = sb.active.t;
  cfg.l = sb.active.l;
  cfg.prob = sb.active.prob;
  cfg.radius = sb.active.radius;
  return cfg;
}

void tb_rh_sb_reset(int reduced, int armed)
{
  int s;
  int b;

  memset(&sb, 0, sizeof(sb));
  sb.reduced = reduced;
  sb.subchannels = reduced ? 1 : 2;
  sb.armed = armed;
  sb.shadow = reset_group();
  sb.active = reset_group();
  sb.row_bits = 16;
  sb.map[0] = LH_MAP_CFG_ROW_BITS(16) | (reduced ? 0u : LH_MAP_CFG_TWO_RANKS) | LH_MAP_CFG_COL_LOW(3);
  memcpy(sb.map_shadow, sb.map, sizeof(sb.map));
  sb.fgr = 1;
  sb.fgr_shadow = 1;
  sb.apply_at = -1;
  sb.cfg_parity_at = -1;
  sb.word_parity_at[0] = -1;
  sb.word_parity_at[1] = -1;
  sb.reset_cycle = -1;
  sb.throttle_interval = 16;
  sb.bound_worst_slack = INT64_MAX;
  sb.timing[(LH_REG_T_RP - LH_REG_T_RCD) / 4] = 6;
  sb.timing[(LH_REG_T_RAS - LH_REG_T_RCD) / 4] = 11;
  sb.timing[(LH_REG_T_RC - LH_REG_T_RCD) / 4] = 16;
  sb.timing[(LH_REG_T_FAW - LH_REG_T_RCD) / 4] = 4;
  sb.timing[(LH_REG_T_WR - LH_REG_T_RCD) / 4] = 17;
  sb.timing[(LH_REG_T_RFC1 - LH_REG_T_RCD) / 4] = 95;
  memcpy(sb.timing_shadow, sb.timing, sizeof(sb.timing));
  for (s = 0; s < 2; s++) {
    lh_rh_pipe_reset(&sb.sub[s].pipe, reduced, lh_rh_seed_for(sb.active.seed, s));
    lh_mit_init(&sb.sub[s].mit);
    for (b = 0; b < LH_RH_BANKS; b++) {
      sb.sub[s].last_pre[b] = INT64_MIN / 2;
    }
  }
}

static unsigned timing_of(unsigned reg)
{
  return sb.timing[(reg - LH_REG_T_RCD) / 4];
}

/* apb write seen in its access cycle */
/* a valid map apply keeps the tracker words unless it moves the row or rank fields */
static void map_apply(void)
{
  lh_map_cfg_t next;
  lh_map_cfg_t now;

  lh_map_cfg_from_regs(&next, sb.reduced, sb.map_shadow[0], sb.map_shadow[1], sb.map_shadow[2],
                       sb.map_shadow[3], sb.map_shadow[4]);
  if (!lh_map_cfg_valid(&next))
    return;
  lh_map_cfg_from_regs(&now, sb.reduced, sb.map[0], sb.map[1], sb.map[2], sb.map[3], sb.map[4]);
  if (next.row_bits != now.row_bits || next.two_ranks != now.two_ranks) {
    lh_rh_clear_all(&sb.sub[0].pipe.rh);
    lh_rh_clear_all(&sb.sub[1].pipe.rh);
  }
  memcpy(sb.map, sb.map_shadow, sizeof(sb.map));
  sb.row_bits = next.row_bits;
}

static void apb_write(int64_t cycle, unsigned addr, uint32_t data)
{
  addr &= 0xFFCu;
  if (addr == LH_REG_LOCK && (data & 1u))
    sb.locked = 1;
  if (addr == LH_REG_IRQ_STATUS) {
    sb.irq &= ~data;
    return;
  }
  if (addr == LH_REG_THROTTLE) {
    sb.throttle_interval = data & 0xFFFFu;
    sb.throttle_force = (data >> 16) & 0xFu;
    return;
  }
  if (addr >= LH_REG_T_RCD && addr <= LH_REG_REF_CTRL && !sb.locked) {
    sb.timing_shadow[(addr - LH_REG_T_RCD) / 4] = data;
    if (addr == LH_REG_REF_CTRL)
      sb.fgr_shadow = data & 1u;
    return;
  }
  if (addr >= LH_REG_MAP_CFG && addr <= LH_REG_MAP_XOR3 && !sb.locked) {
    sb.map_shadow[(addr - LH_REG_MAP_CFG) / 4] = data;
    return;
  }
  switch (addr) {
  case LH_REG_RH_MIT_COUNT: sb.mit_count = 0; return;
  case LH_REG_RH_MIT_SAMPLE: sb.mit_sample = 0; return;
  case LH_REG_RH_MIT_ACTS: sb.mit_acts = 0; return;
  case LH_REG_RH_TO_HEAVY: sb.to_heavy = 0; return;
  case LH_REG_RH_HEAVY_WINDOWS: sb.heavy_windows = 0; return;
  case LH_REG_RH_TO_LIGHT: sb.to_light = 0; return;
  case LH_REG_RH_THROTTLES: sb.throttles = 0; sb.throttles_near_edge = 0; return;
  case LH_REG_RH_PARITY_ERRS: sb.parity_errs = 0; return;
  default: break;
  }
  if (sb.locked)
    return;
  switch (addr) {
  case LH_REG_RH_CFG: sb.shadow.radius = data & 3u; break;
  case LH_REG_RH_THRESH:
    sb.shadow.t = data & 0x1FFFu;
    sb.shadow.l = (data >> 16) & 0x1FFFu;
    break;
  case LH_REG_RH_PROB: sb.shadow.prob = data & 0xFFFFu; break;
  case LH_REG_RH_SEED: sb.shadow.seed = data; break;
  case LH_REG_RH_WINDOW: sb.shadow.refs = data & 0xFFFFu; break;
  case LH_REG_METER_IVL: sb.shadow.meter_ivl = data & 0xFFFFFFu; break;
  case LH_REG_METER_BUDGET: sb.shadow.budget = data & 0xFFFFu; break;
  case LH_REG_RH_INJECT:
    if (data & 1u)
      sb.cfg_parity_at = cycle + 2;
    if (data & 2u)
      sb.word_parity_at[0] = cycle + 2;
    if (data & 4u)
      sb.word_parity_at[1] = cycle + 2;
    break;
  case LH_REG_APPLY:
    if (data & LH_APPLY_TRACKER) {
      sb.apply_at = cycle + 2;
      sb.apply_cfg = sb.shadow;
      sb.apply_valid = group_valid(&sb.shadow);
      sb.apply_clear = !sb.apply_valid || sb.shadow.t < sb.active.t ||
                       sb.shadow.radius > sb.active.radius || sb.shadow.refs != sb.active.refs;
    }
    /* timing applies wait for quiescence, when the tracker is idle */
    if (data & LH_APPLY_TIMING) {
      memcpy(sb.timing, sb.timing_shadow, sizeof(sb.timing));
      if (sb.fgr_shadow != sb.fgr) {
        sb.fgr = sb.fgr_shadow;
        lh_rh_clear_all(&sb.sub[0].pipe.rh);
        lh_rh_clear_all(&sb.sub[1].pipe.rh);
      }
    }
    if (data & LH_APPLY_MAP)
      map_apply();
    break;
  default: break;
  }
}

static int busy_banks(const subch_t *sub)
{
  int count = 0;
  int b;

  for (b = 0; b < LH_RH_BANKS; b++)
    count += lh_mit_busy(&sub->mit, (unsigned)b);
  return count;
}

/* B_MIT of the interface specification, with every refresh of the bank in the span added */
static int64_t mitigation_bound(int64_t victims, int busy, int64_t refreshes)
{
  int64_t per_victim = timing_of(LH_REG_T_RC) + timing_of(LH_REG_T_RAS) + timing_of(LH_REG_T_RP) +
                       2 * busy + timing_of(LH_REG_T_FAW);

  return 8 + timing_of(LH_REG_T_WR) + timing_of(LH_REG_T_RP) + victims * per_victim +
         refreshes * (timing_of(LH_REG_T_RFC1) + timing_of(LH_REG_T_RP));
}

static void close_bank(int s, unsigned bank, int64_t cycle)
{
  bound_check_t *check = &sb.sub[s].bound[bank];
  int64_t limit;
  int64_t elapsed;

  if (!check->pending)
    return;
  check->pending = 0;
  limit = mitigation_bound(check->victims, check->busy_banks_max, check->refreshes);
  elapsed = cycle - check->trigger_cycle;
  sb.bound_checks++;
  if (limit - elapsed < sb.bound_worst_slack) {
    sb.bound_worst_slack = limit - elapsed;
    sb.bound_worst_elapsed = elapsed;
    sb.bound_worst_limit = limit;
  }
  if (elapsed > limit)
    sb_error(cycle, "last victim PRE later than B_MIT after its trigger", s, bank, 0, (long)limit);
}

static unsigned bank_of(uint64_t word)
{
  unsigned rank = (unsigned)(word >> 7) & 1u;
  unsigned bg = (unsigned)(word >> 8) & 7u;
  unsigned bank = (unsigned)(word >> 11) & 3u;

  return lh_rh_bank_index(sb.reduced, rank, bg, bank);
}

static void charge(unsigned port)
{
  unsigned budget = sb.active.budget;
  int64_t left = (int64_t)sb.active.meter_ivl - 1 - sb.meter_count;

  sb.charge[port]++;
  if (budget != 0 && sb.charge[port] > budget && !((sb.throttled >> port) & 1u)) {
    sb.throttled |= 1u << port;
    sb.throttles++;
    if (left < 2 || sb.meter_count < 2)
      sb.throttles_near_edge++;
    sb.irq |= LH_IRQ_THROTTLE;
  }
}

static void row_command(int s, int64_t cycle, uint64_t word, int port, int demand)
{
  subch_t *sub = &sb.sub[s];
  unsigned op = (unsigned)word & 0xFu;
  unsigned rank = (unsigned)(word >> 7) & 1u;
  unsigned bank = bank_of(word);
  unsigned row = (unsigned)(word >> 13) & 0xFFFFu;
  unsigned expected;
  unsigned entry_port;
  unsigned b;
  int is_mit = 0;

  if (op == OP_ACT) {
    if (lh_mit_expected(&sub->mit, bank, &expected, &entry_port) && expected == row) {
      is_mit = 1;
      lh_mit_issue(&sub->mit, bank, row, cycle);
      sub->bank_mit_acts[bank]++;
      sb.mit_acts++;
      charge(entry_port);
    } else if (lh_mit_busy(&sub->mit, bank) && sub->record[bank][0].trigger_cycle + 3 < cycle - 1) {
      sb_error(cycle, "demand ACT to a bank with a mitigation queued", s, bank, row,
               lh_mit_expected(&sub->mit, bank, &expected, &entry_port) ? (long)expected : -1L);
    } else if (!demand) {
      sb_error(cycle, "ACT of a row that no port requested and no mitigation needs", s, bank, row, -1);
    }
    sub->updated_valid[cycle % SB_DELAY] = 1;
    sub->updated_addr[cycle % SB_DELAY] = (uint32_t)(row << 7) | (bank_of(word) & 3u) << 25 |
                                          ((unsigned)(word >> 8) & 7u) << 27 | rank << 30;
    sub->updated_mit[cycle % SB_DELAY] = is_mit;
    sub->updated_port[cycle % SB_DELAY] = is_mit ? entry_port : (unsigned)(port < 0 ? 0 : port);
    return;
  }

  /* the bound of an exhausted entry ends at the PRE that closes its last victim */
  if (op == OP_PRE) {
    sub->last_pre[bank] = cycle;
    close_bank(s, bank, cycle);
  }
  if (op == OP_PREAB || op == OP_REFAB)
    for (b = 0; b < LH_RH_BANKS; b++)
      if (((b / 4) / lh_rh_bgs(sb.reduced)) == rank) {
        sub->last_pre[b] = cycle;
        close_bank(s, b, cycle);
      }

  /* refreshes for the windows and the bound */
  if (op == OP_REFAB || op == OP_REFSB) {
    unsigned index = (unsigned)(word >> 11) & 3u;
    unsigned window = sb.fgr ? 2u * sb.active.refs : sb.active.refs;

    for (b = 0; b < LH_RH_BANKS; b++)
      if (((b / 4) / lh_rh_bgs(sb.reduced)) == rank && (op == OP_REFAB || b % 4 == index))
        sub->bank_refreshes[b]++;
    if (op == OP_REFAB || index == 3) {
      sub->refresh_sets[rank]++;
      /* an ACT issued after the refresh counts in the new window */
      if (window != 0 && sub->refresh_sets[rank] % window == 0)
        sub->tick_at[(cycle + 2) % SB_DELAY] |= 1u << rank;
    }
  }
  if (op == OP_SRX)
    lh_rh_clear_all(&sub->pipe.rh);
}

static void escape_account(int s, const lh_rh_t *rh, uint32_t addr, int mit)
{
  unsigned row = (addr >> 7) & 0xFFFFu;
  unsigned bank = (addr >> 25) & 3u;
  unsigned bg = (addr >> 27) & 7u;
  unsigned rank = (addr >> 30) & 1u;
  unsigned index = lh_rh_subbank_index(sb.reduced, rank, bg, bank, lh_rh_row_subbank(row, sb.row_bits));
  const lh_rh_subbank_t *word = &rh->subbank[index];
  unsigned *run;

  if (mit)
    return;
  if (!(sb.fail_closed || word->state == LH_RH_FRESH_HEAVY || word->mode != LH_RH_LIGHT))
    return;
  /* rows of one bank only: the attack tests hammer a single bank */
  run = &sb.sub[s].run[row + (rank ? SB_ROWS : 0)];
  sb.eligible[sb.phase]++;
  (*run)++;
  if (*run >= sb.active.t) {
    sb.escapes[sb.phase]++;
    *run = 0;
  }
}

/* first victim ACT of an entry ends the run of its aggressor */
static void escape_mitigated(int s, unsigned bank, unsigned aggressor)
{
  unsigned rank = bank / (4 * lh_rh_bgs(sb.reduced));
  unsigned *run = &sb.sub[s].run[aggressor + (rank ? SB_ROWS : 0)];

  if (*run > 0) {
    sb.runs_mitigated[sb.phase]++;
    *run = 0;
  }
}

static void subchannel_cycle(int s, int64_t cycle, uint64_t word, int port, int demand, int clear,
                             int load)
{
  subch_t *sub = &sb.sub[s];
  lh_rh_inputs_t in;
  lh_rh_outputs_t now;
  lh_rh_cfg_t cfg = model_cfg();
  unsigned op = (unsigned)word & 0xFu;
  int slot = (int)(cycle % SB_DELAY);
  int head_before[LH_RH_BANKS];
  unsigned first_victim[LH_RH_BANKS];
  int busy;
  int b;

  for (b = 0; b < LH_RH_BANKS; b++) {
    head_before[b] = sub->mit.queue[b].count;
    first_victim[b] = sub->mit.queue[b].count ? sub->mit.queue[b].entry[0].next : 0;
  }
  sub->updated_valid[slot] = 0;
  if (op != OP_NOP)
    row_command(s, cycle, word, port, demand);
  for (b = 0; b < LH_RH_BANKS; b++)
    if (head_before[b] && sub->mit.queue[b].count && sub->mit.queue[b].entry[0].next != first_victim[b])
      escape_mitigated(s, (unsigned)b, sub->mit.queue[b].entry[0].aggressor);

  memset(&in, 0, sizeof(in));
  in.act_valid = op == OP_ACT;
  in.act_addr = sub->updated_addr[slot];
  in.act_mit = sub->updated_mit[slot];
  in.act_port = sub->updated_port[slot];
  in.window_tick = sub->tick_at[slot];
  sub->tick_at[slot] = 0;
  in.clear_all = clear;
  in.fail_closed = sb.fail_closed;
  in.lfsr_load = load;
  in.seed = lh_rh_seed_for(sb.active.seed, s);
  in.inject_parity = sb.word_parity_at[s] == cycle;
  in.cfg = cfg;
  lh_rh_pipe_cycle(&sub->pipe, &in, &now);

  /* the ACT updated in this cycle, two cycles after its issue */
  {
    int updated = (int)((cycle + SB_DELAY - 2) % SB_DELAY);

    if (sub->updated_valid[updated])
      escape_account(s, &sub->pipe.rh, sub->updated_addr[updated], sub->updated_mit[updated]);
    sub->updated_valid[updated] = 0;
  }

  /* trigger of the ACT issued three cycles ago */
  if (now.out.valid) {
    unsigned bank = now.out.bank;
    int before = sub->mit.queue[bank].count;
    int errors = sub->mit.errors;

    if (now.out.sample)
      sb.mit_sample++;
    else
      sb.mit_count++;
    lh_mit_trigger(&sub->mit, &cfg, &now.out);
    if (sub->mit.errors != errors)
      sb_error(cycle, now.out.widen ? "widening trigger with an empty queue" : "trigger with a full queue", s,
               bank, now.out.row, -1);
    if (sub->mit.queue[bank].count > before) {
      entry_record_t *record = &sub->record[bank][sub->mit.queue[bank].count - 1];

      record->trigger_cycle = cycle - 3;
      record->bank_acts_at_trigger = sub->bank_mit_acts[bank];
      record->refreshes_at_trigger = sub->bank_refreshes[bank];
      record->busy_banks_max = 0;
    }
  }
  if (now.out.events & LH_RH_EV_TO_HEAVY) {
    sb.to_heavy++;
    sb.irq |= LH_IRQ_RH_HEAVY;
  }
  if (now.out.events & LH_RH_EV_HEAVY_WINDOW)
    sb.heavy_windows++;
  if (now.out.events & LH_RH_EV_TO_LIGHT)
    sb.to_light++;
  if (now.out.events & LH_RH_EV_PARITY) {
    sb.parity_errs++;
    sb.irq |= LH_IRQ_RH_PARITY;
  }

  /* retirement, and the bound of a retired entry waits for its closing PRE */
  busy = busy_banks(sub);
  for (b = 0; b < LH_RH_BANKS; b++) {
    int count = sub->mit.queue[b].count;
    int i;

    for (i = 0; i < count; i++)
      if (sub->record[b][i].busy_banks_max < busy)
        sub->record[b][i].busy_banks_max = busy;
  }
  for (b = 0; b < LH_RH_BANKS; b++)
    head_before[b] = sub->mit.queue[b].count;
  lh_mit_retire(&sub->mit, cycle);
  for (b = 0; b < LH_RH_BANKS; b++) {
    int i;

    if (sub->mit.queue[b].count == head_before[b])
      continue;
    sub->bound[b].pending = 1;
    sub->bound[b].trigger_cycle = sub->record[b][0].trigger_cycle;
    sub->bound[b].victims = sub->bank_mit_acts[b] - sub->record[b][0].bank_acts_at_trigger;
    sub->bound[b].refreshes = sub->bank_refreshes[b] - sub->record[b][0].refreshes_at_trigger;
    sub->bound[b].busy_banks_max = sub->record[b][0].busy_banks_max;
    for (i = 1; i < head_before[b]; i++)
      sub->record[b][i - 1] = sub->record[b][i];
    /* the closing PRE can come before the retirement */
    if (sub->last_pre[b] > sub->mit.queue[b].last_act)
      close_bank(s, (unsigned)b, sub->last_pre[b]);
  }
}

static void meter_cycle(void)
{
  if (sb.meter_count + 1 >= (int64_t)sb.active.meter_ivl) {
    sb.meter_count = 0;
    memset(sb.charge, 0, sizeof(sb.charge));
    sb.throttled = 0;
  } else {
    sb.meter_count++;
  }
}

/* one clock cycle as seen at the ports: the apb access cycle and both row slots */
void tb_rh_sb_cycle(long long cycle, int apb_write_valid, int apb_addr, int apb_data,
                    long long cmd0_0, long long cmd0_1, int port0, int port1, int demand0,
                    int demand1)
{
  int clear = 0;
  int load = 0;
  int s;

  if (sb.reset_cycle < 0)
    sb.reset_cycle = cycle;

  /* tracker apply and injected configuration parity, two cycles after their write */
  if (sb.apply_at == cycle) {
    sb.apply_at = -1;
    clear = sb.apply_clear;
    if (sb.apply_valid) {
      sb.active = sb.apply_cfg;
      sb.fail_closed = 0;
      sb.refused = 0;
      load = 1;
    } else {
      sb.fail_closed = 1;
      sb.refused = 1;
      sb.irq |= LH_IRQ_APPLY_REFUSED | LH_IRQ_RH_FAIL_CLOSED;
    }
  }
  if (sb.cfg_parity_at == cycle) {
    sb.cfg_parity_at = -1;
    sb.fail_closed = 1;
    sb.irq |= LH_IRQ_RH_FAIL_CLOSED;
    clear = 1;
  }

  for (s = 0; s < sb.subchannels; s++)
    subchannel_cycle(s, cycle, (uint64_t)(s ? cmd0_1 : cmd0_0), s ? port1 : port0, s ? demand1 : demand0,
                     clear, load);
  meter_cycle();

  if (apb_write_valid)
    apb_write(cycle, (unsigned)apb_addr, (uint32_t)apb_data);
}

void tb_rh_sb_phase(int phase)
{
  sb.phase = phase % SB_PHASES;
  memset(sb.sub[0].run, 0, sizeof(sb.sub[0].run));
  memset(sb.sub[1].run, 0, sizeof(sb.sub[1].run));
}

void tb_rh_sb_escapes(int phase, long long *eligible, long long *mitigated, long long *escapes)
{
  *eligible = sb.eligible[phase % SB_PHASES];
  *mitigated = sb.runs_mitigated[phase % SB_PHASES];
  *escapes = sb.escapes[phase % SB_PHASES];
}

/* predicted register contents */
int tb_rh_sb_register(int addr)
{
  switch ((unsigned)addr) {
  case LH_REG_RH_MIT_COUNT: return (int)sb.mit_count;
  case LH_REG_RH_MIT_SAMPLE: return (int)sb.mit_sample;
  case LH_REG_RH_MIT_ACTS: return (int)sb.mit_acts;
  case LH_REG_RH_TO_HEAVY: return (int)sb.to_heavy;
  case LH_REG_RH_HEAVY_WINDOWS: return (int)sb.heavy_windows;
  case LH_REG_RH_TO_LIGHT: return (int)sb.to_light;
  case LH_REG_RH_THROTTLES: return (int)sb.throttles;
  case LH_REG_RH_PARITY_ERRS: return (int)sb.parity_errs;
  case LH_REG_RH_STATUS: return sb.fail_closed | sb.refused << 1 | (int)(sb.throttled << 4);
  case LH_REG_IRQ_STATUS: return (int)sb.irq;
  case LH_REG_RH_CFG: return (int)sb.shadow.radius;
  case LH_REG_RH_THRESH: return (int)(sb.shadow.t | sb.shadow.l << 16);
  case LH_REG_RH_PROB: return (int)sb.shadow.prob;
  case LH_REG_RH_SEED: return (int)sb.shadow.seed;
  case LH_REG_RH_WINDOW: return (int)sb.shadow.refs;
  case LH_REG_METER_IVL: return (int)sb.shadow.meter_ivl;
  case LH_REG_METER_BUDGET: return (int)sb.shadow.budget;
  default: return 0;
  }
}

int tb_rh_sb_throttles_near_edge(void)
{
  return (int)sb.throttles_near_edge;
}

int tb_rh_sb_throttled(void)
{
  return (int)sb.throttled;
}

int tb_rh_sb_fail_closed(void)
{
  return sb.fail_closed;
}

int tb_rh_sb_mode(int sub, int rank, int bg, int bank, int row)
{
  unsigned index = lh_rh_subbank_index(sb.reduced, (unsigned)rank, (unsigned)bg, (unsigned)bank,
                                       lh_rh_row_subbank((unsigned)row, sb.row_bits));
  const lh_rh_subbank_t *word = &sb.sub[sub & 1].pipe.rh.subbank[index];

  if (word->state == LH_RH_FRESH_LIGHT)
    return LH_RH_LIGHT;
  if (word->state == LH_RH_FRESH_HEAVY)
    return LH_RH_HEAVY;
  return word->mode;
}

/* queued mitigations left, which an idle block must not have */
int tb_rh_sb_pending(void)
{
  int pending = 0;
  int s;
  int b;

  for (s = 0; s < sb.subchannels; s++)
    for (b = 0; b < LH_RH_BANKS; b++)
      pending += sb.sub[s].mit.queue[b].count;
  return pending;
}

int tb_rh_sb_errors(void)
{
  return sb.errors;
}

void tb_rh_sb_summary(void)
{
  printf("rh scoreboard: %lld count and %lld sample triggers, %lld mitigation ACTs, %lld bound checks",
         (long long)sb.mit_count, (long long)sb.mit_sample, (long long)sb.mit_acts,
         (long long)sb.bound_checks);
  if (sb.bound_checks)
    printf(", least slack %lld cycles (%lld of %lld)", (long long)sb.bound_worst_slack,
           (long long)sb.bound_worst_elapsed, (long long)sb.bound_worst_limit);
  printf(", %d errors\n", sb.errors);
}

#ifdef __cplusplus
}
#endif
