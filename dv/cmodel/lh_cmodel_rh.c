#include "lh_cmodel_rh.h"

#include <string.h>

#define LH_RH_BANKS_PER_BG 4
#define LH_RH_SUBBANKS_PER_BANK 4
#define LH_RH_FORWARD_CYCLES 3

static lh_rh_pipe_t dpi_pipe;

uint32_t lh_rh_lfsr_step(uint32_t state)
{
  uint32_t feedback = ((state >> 31) ^ (state >> 21) ^ (state >> 1) ^ state) & 1u;

  return (state << 1) | feedback;
}

uint32_t lh_rh_lfsr_advance(uint32_t state)
{
  int i;

  for (i = 0; i < 32; i++)
    state = lh_rh_lfsr_step(state);
  return state;
}

uint32_t lh_rh_seed_for(uint32_t seed, int subch)
{
  return subch ? (seed << 16) | (seed >> 16) : seed;
}

unsigned lh_rh_ranks(int reduced)
{
  return reduced ? 1u : 2u;
}

unsigned lh_rh_bgs(int reduced)
{
  return reduced ? 2u : 8u;
}

unsigned lh_rh_bank_index(int reduced, unsigned rank, unsigned bg, unsigned bank)
{
  return (rank * lh_rh_bgs(reduced) + bg) * LH_RH_BANKS_PER_BG + bank;
}

unsigned lh_rh_subbank_index(int reduced, unsigned rank, unsigned bg, unsigned bank,
                             unsigned subbank)
{
  return lh_rh_bank_index(reduced, rank, bg, bank) * LH_RH_SUBBANKS_PER_BANK + subbank;
}

unsigned lh_rh_row_subbank(unsigned row, unsigned row_bits)
{
  return (row >> (row_bits - 2)) & 3u;
}

unsigned lh_rh_row_tag(unsigned row, unsigned row_bits)
{
  return row & ((1u << (row_bits - 2)) - 1u);
}

int lh_rh_cfg_valid(const lh_rh_cfg_t *cfg, uint32_t seed, unsigned refs,
                    unsigned meter_ivl)
{
  if (cfg->t < 8 || cfg->t > 0x1FFFu)
    return 0;
  if (cfg->l < 1 || cfg->l > cfg->t / 2)
    return 0;
  if (cfg->radius < 1 || cfg->radius > 2)
    return 0;
  if ((uint64_t)cfg->prob * cfg->t < (1u << 19))
    return 0;
  if (cfg->prob > 16384)
    return 0;
  if (seed == 0 || refs < 4 || meter_ivl < 16)
    return 0;
  return 1;
}

static void make_fresh(lh_rh_subbank_t *sb, int state)
{
  memset(sb->tag, 0, sizeof(sb->tag));
  memset(sb->count, 0, sizeof(sb->count));
  sb->spill = 0;
  sb->mode = state == LH_RH_FRESH_HEAVY ? LH_RH_HEAVY : LH_RH_LIGHT;
  sb->state = state;
  sb->age = 0;
}

void lh_rh_init(lh_rh_t *rh, int reduced, uint32_t seed)
{
  int i;

  memset(rh, 0, sizeof(*rh));
  rh->reduced = reduced;
  rh->lfsr = seed;
  for (i = 0; i < LH_RH_SUBBANKS; i++) {
    make_fresh(&rh->subbank[i], LH_RH_FRESH_LIGHT);
    rh->subbank[i].written = INT64_MIN / 2;
  }
}

void lh_rh_load_lfsr(lh_rh_t *rh, uint32_t seed)
{
  rh->lfsr = seed;
}

void lh_rh_clear_all(lh_rh_t *rh)
{
  int i;

  for (i = 0; i < LH_RH_SUBBANKS; i++) {
    rh->subbank[i].state = LH_RH_FRESH_HEAVY;
    rh->subbank[i].age = 0;
  }
}

void lh_rh_window_tick(lh_rh_t *rh, unsigned rank)
{
  unsigned per_rank = lh_rh_bgs(rh->reduced) * LH_RH_BANKS_PER_BG * LH_RH_SUBBANKS_PER_BANK;
  unsigned i;

  for (i = rank * per_rank; i < (rank + 1) * per_rank; i++)
    if (rh->subbank[i].age < LH_RH_AGE_MAX)
      rh->subbank[i].age++;
}

void lh_rh_inject_parity(lh_rh_t *rh)
{
  rh->inject_pending = 1;
}

static int find_entry(const lh_rh_subbank_t *sb, unsigned tag)
{
  int i;

  for (i = 0; i < LH_RH_ENTRIES; i++)
    if (sb->count[i] != 0 && sb->tag[i] == tag)
      return i;
  return -1;
}

static int find_free(const lh_rh_subbank_t *sb)
{
  int i;

  for (i = 0; i < LH_RH_ENTRIES; i++)
    if (sb->count[i] == 0)
      return i;
  return -1;
}

void lh_rh_update(lh_rh_t *rh, const lh_rh_cfg_t *cfg, int fail_closed,
                  const lh_rh_act_t *act, int64_t cycle, lh_rh_result_t *result)
{
  unsigned index = lh_rh_subbank_index(rh->reduced, act->rank, act->bg, act->bank,
                                       lh_rh_row_subbank(act->row, cfg->row_bits));
  lh_rh_subbank_t *sb = &rh->subbank[index];
  unsigned tag = lh_rh_row_tag(act->row, cfg->row_bits);
  uint32_t state = rh->lfsr;
  unsigned prob = fail_closed ? LH_RH_PROB_DEFAULT : cfg->prob;
  unsigned estimate;
  int entry;
  int age;
  int i;

  memset(result, 0, sizeof(*result));
  rh->lfsr = lh_rh_lfsr_advance(rh->lfsr);

  /* stored word, fresh state or parity error, which also drops the age */
  age = sb->age;
  if (sb->state == LH_RH_WORD && sb->bad_parity &&
      cycle - sb->written > LH_RH_FORWARD_CYCLES) {
    result->events |= LH_RH_EV_PARITY;
    sb->state = LH_RH_FRESH_HEAVY;
    age = 0;
  }
  if (sb->state != LH_RH_WORD)
    make_fresh(sb, sb->state);
  sb->age = age;

  /* window boundaries since the last update */
  if (sb->age > 0) {
    int old = sb->mode;

    memset(sb->count, 0, sizeof(sb->count));
    sb->spill = 0;
    if (old == LH_RH_HEAVY) {
      result->events |= LH_RH_EV_HEAVY_WINDOW;
      sb->mode = sb->age == 1 ? LH_RH_OVERLAP : LH_RH_LIGHT;
    } else {
      sb->mode = LH_RH_LIGHT;
    }
    if (old != LH_RH_LIGHT && sb->mode == LH_RH_LIGHT)
      result->events |= LH_RH_EV_TO_LIGHT;
  }

  /* a lowered limit */
  if (sb->spill > cfg->l) {
    sb->spill = cfg->l;
    if (sb->mode != LH_RH_HEAVY) {
      sb->mode = LH_RH_HEAVY;
      result->events |= LH_RH_EV_TO_HEAVY;
    }
  }

  /* misra-gries update */
  entry = find_entry(sb, tag);
  if (entry >= 0) {
    sb->count[entry]++;
  } else {
    entry = find_free(sb);
    if (entry >= 0) {
      sb->tag[entry] = (uint16_t)tag;
      sb->count[entry] = 1;
    } else {
      for (i = 0; i < LH_RH_ENTRIES; i++)
        sb->count[i]--;
      if (sb->mode != LH_RH_HEAVY)
        sb->spill++;
      if (sb->mode != LH_RH_HEAVY && sb->spill >= cfg->l) {
        sb->spill = cfg->l;
        sb->mode = LH_RH_HEAVY;
        result->events |= LH_RH_EV_TO_HEAVY;
      }
    }
  }

  /* count trigger and sample */
  estimate = sb->spill + (entry >= 0 ? sb->count[entry] : 0u);
  if (estimate >= cfg->t) {
    result->valid = 1;
    if (entry >= 0)
      sb->count[entry] = 0;
  } else if (!act->mit && (fail_closed || sb->mode != LH_RH_LIGHT) &&
             (state & 0xFFFFu) < prob) {
    result->valid = 1;
    result->sample = 1;
  }
  result->bank = lh_rh_bank_index(rh->reduced, act->rank, act->bg, act->bank);
  result->row = act->row;
  result->widen = act->mit;
  result->port = act->port;

  /* write back */
  sb->state = LH_RH_WORD;
  sb->age = 0;
  sb->written = cycle;
  sb->bad_parity = rh->inject_pending;
  rh->inject_pending = 0;
}

void lh_rh_pipe_reset(lh_rh_pipe_t *pipe, int reduced, uint32_t seed)
{
  memset(pipe, 0, sizeof(*pipe));
  lh_rh_init(&pipe->rh, reduced, seed);
}

static void decode_act(uint32_t addr, int mit, unsigned port, lh_rh_act_t *act)
{
  act->row = (addr >> 7) & 0xFFFFu;
  act->bank = (addr >> 25) & 3u;
  act->bg = (addr >> 27) & 7u;
  act->rank = (addr >> 30) & 1u;
  act->mit = mit;
  act->port = port & 3u;
}

void lh_rh_pipe_cycle(lh_rh_pipe_t *pipe, const lh_rh_inputs_t *in,
                      lh_rh_outputs_t *now)
{
  lh_rh_act_t act;
  unsigned rank;

  now->out = pipe->out;
  now->idle = !(in->act_valid || pipe->stage_valid[0] || pipe->stage_valid[1] ||
                pipe->stage_valid[2]);

  /* stage c under this cycle's configuration and seed, then ticks, and a clear last
     so that it leaves age 0 */
  if (in->inject_parity)
    lh_rh_inject_parity(&pipe->rh);
  if (in->lfsr_load)
    lh_rh_load_lfsr(&pipe->rh, in->seed);
  memset(&pipe->out, 0, sizeof(pipe->out));
  if (pipe->stage_valid[1]) {
    decode_act(pipe->stage_addr[1], pipe->stage_mit[1], pipe->stage_port[1], &act);
    lh_rh_update(&pipe->rh, &in->cfg, in->fail_closed, &act, pipe->cycle, &pipe->out);
  }
  for (rank = 0; rank < lh_rh_ranks(pipe->rh.reduced); rank++)
    if ((in->window_tick >> rank) & 1u)
      lh_rh_window_tick(&pipe->rh, rank);
  if (in->clear_all)
    lh_rh_clear_all(&pipe->rh);

  /* advance stages */
  pipe->stage_valid[2] = pipe->stage_valid[1];
  pipe->stage_valid[1] = pipe->stage_valid[0];
  pipe->stage_addr[1] = pipe->stage_addr[0];
  pipe->stage_mit[1] = pipe->stage_mit[0];
  pipe->stage_port[1] = pipe->stage_port[0];
  pipe->stage_valid[0] = in->act_valid;
  pipe->stage_addr[0] = in->act_addr;
  pipe->stage_mit[0] = in->act_mit;
  pipe->stage_port[0] = in->act_port;
  pipe->cycle++;
}

void lh_mit_init(lh_mit_t *mit)
{
  int i;

  memset(mit, 0, sizeof(*mit));
  for (i = 0; i < LH_RH_BANKS; i++)
    mit->queue[i].last_act = INT64_MIN / 2;
}

void lh_mit_victims(unsigned row, unsigned radius, unsigned row_bits,
                    unsigned *low, unsigned *high)
{
  unsigned top = (1u << row_bits) - 1u;

  *low = row >= radius ? row - radius : 0u;
  *high = row + radius <= top ? row + radius : top;
}

static void skip_aggressor(lh_mit_entry_t *entry)
{
  if (entry->skip && entry->next == entry->aggressor)
    entry->next++;
}

void lh_mit_trigger(lh_mit_t *mit, const lh_rh_cfg_t *cfg,
                    const lh_rh_result_t *trig)
{
  lh_mit_queue_t *queue = &mit->queue[trig->bank];
  lh_mit_entry_t *entry;
  unsigned low;
  unsigned high;

  if (!trig->valid)
    return;
  lh_mit_victims(trig->row, cfg->radius, cfg->row_bits, &low, &high);

  /* demand trigger, new entry at the tail */
  if (!trig->widen) {
    if (queue->count == LH_RH_QUEUE) {
      mit->errors++;
      return;
    }
    entry = &queue->entry[queue->count++];
    entry->next = low;
    entry->high = high;
    entry->aggressor = trig->row;
    entry->skip = 1;
    entry->sample = trig->sample;
    entry->port = trig->port;
    skip_aggressor(entry);
    return;
  }

  /* mitigation trigger, widen the head */
  if (queue->count == 0) {
    mit->errors++;
    return;
  }
  entry = &queue->entry[0];
  if (low < entry->next)
    entry->next = low;
  if (high > entry->high)
    entry->high = high;
  if (entry->next <= entry->aggressor && entry->aggressor <= entry->high)
    entry->skip = 0;
  skip_aggressor(entry);
}

int lh_mit_expected(const lh_mit_t *mit, unsigned bank, unsigned *row, unsigned *port)
{
  const lh_mit_queue_t *queue = &mit->queue[bank];

  if (queue->count == 0 || queue->entry[0].next > queue->entry[0].high)
    return 0;
  *row = queue->entry[0].next;
  *port = queue->entry[0].port;
  return 1;
}

int lh_mit_issue(lh_mit_t *mit, unsigned bank, unsigned row, int64_t cycle)
{
  lh_mit_queue_t *queue = &mit->queue[bank];
  unsigned expected;
  unsigned port;

  if (!lh_mit_expected(mit, bank, &expected, &port) || expected != row) {
    mit->errors++;
    return 0;
  }
  queue->entry[0].next++;
  skip_aggressor(&queue->entry[0]);
  queue->last_act = cycle;
  return 1;
}

/* call after the triggers of the cycle are applied */
void lh_mit_retire(lh_mit_t *mit, int64_t cycle)
{
  int bank;
  int i;

  for (bank = 0; bank < LH_RH_BANKS; bank++) {
    lh_mit_queue_t *queue = &mit->queue[bank];

    if (queue->count == 0 || queue->entry[0].next <= queue->entry[0].high ||
        queue->last_act + LH_RH_LATENCY > cycle)
      continue;
    for (i = 1; i < queue->count; i++)
      queue->entry[i - 1] = queue->entry[i];
    queue->count--;
  }
}

int lh_mit_busy(const lh_mit_t *mit, unsigned bank)
{
  return mit->queue[bank].count != 0;
}

void lh_rh_dpi_reset(int reduced, int seed)
{
  lh_rh_pipe_reset(&dpi_pipe, reduced, (uint32_t)seed);
}

void lh_rh_dpi_cycle(int rst_n, int act_valid, int act_addr, int act_mit, int act_port,
                     int window_tick, int clear_all, int fail_closed, int lfsr_load,
                     int seed, int inject_parity, int row_bits, int t, int l, int prob,
                     int *trig_valid, int *trig_bank, int *trig_row, int *trig_widen,
                     int *trig_sample, int *trig_port, int *events, int *idle)
{
  lh_rh_inputs_t in;
  lh_rh_outputs_t now;

  memset(&in, 0, sizeof(in));
  in.act_valid = act_valid & 1;
  in.act_addr = (uint32_t)act_addr;
  in.act_mit = act_mit & 1;
  in.act_port = (unsigned)act_port & 3u;
  in.window_tick = (unsigned)window_tick;
  in.clear_all = clear_all & 1;
  in.fail_closed = fail_closed & 1;
  in.lfsr_load = lfsr_load & 1;
  in.seed = (uint32_t)seed;
  in.inject_parity = inject_parity & 1;
  in.cfg.row_bits = (unsigned)row_bits;
  in.cfg.t = (unsigned)t;
  in.cfg.l = (unsigned)l;
  in.cfg.prob = (unsigned)prob;
  in.cfg.radius = 1;

  if (!rst_n) {
    now.out = dpi_pipe.out;
    now.idle = 1;
    lh_rh_pipe_reset(&dpi_pipe, dpi_pipe.rh.reduced, (uint32_t)seed);
  } else {
    lh_rh_pipe_cycle(&dpi_pipe, &in, &now);
  }
  *trig_valid = now.out.valid;
  *trig_bank = (int)now.out.bank;
  *trig_row = (int)now.out.row;
  *trig_widen = now.out.widen;
  *trig_sample = now.out.sample;
  *trig_port = (int)now.out.port;
  *events = (int)now.out.events;
  *idle = now.idle;
}

int lh_rh_dpi_mode(int subbank)
{
  const lh_rh_subbank_t *sb = &dpi_pipe.rh.subbank[subbank & (LH_RH_SUBBANKS - 1)];

  if (sb->state == LH_RH_FRESH_LIGHT)
    return LH_RH_LIGHT;
  if (sb->state == LH_RH_FRESH_HEAVY)
    return LH_RH_HEAVY;
  return sb->mode;
}

int lh_rh_dpi_spill(int subbank)
{
  return (int)dpi_pipe.rh.subbank[subbank & (LH_RH_SUBBANKS - 1)].spill;
}

int lh_rh_dpi_lfsr(void)
{
  return (int)dpi_pipe.rh.lfsr;
}

int lh_rh_dpi_valid(int t, int l, int radius, int prob, int seed, int refs,
                    int meter_ivl)
{
  lh_rh_cfg_t cfg;

  cfg.row_bits = 16;
  cfg.t = (unsigned)t;
  cfg.l = (unsigned)l;
  cfg.radius = (unsigned)radius;
  cfg.prob = (unsigned)prob;
  return lh_rh_cfg_valid(&cfg, (uint32_t)seed, (unsigned)refs, (unsigned)meter_ivl);
}
