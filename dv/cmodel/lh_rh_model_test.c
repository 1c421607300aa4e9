#include <stdio.h>
#include <string.h>

#include "lh_cmodel_rh.h"

#define SEED 0x2545F491u

/* sample decisions of the first 64 acts from SEED, bit i for act i, worked
   out separately from the polynomial */
#define SAMPLES_PROB_4000 0x20000407238a4010ull
#define SAMPLES_PROB_0800 0x0000000400000000ull

static int errors;
static int checks;
static int64_t now;

static void check(int ok, const char *what)
{
  checks++;
  if (!ok) {
    errors++;
    printf("ERROR: %s\n", what);
  }
}

static lh_rh_cfg_t make_cfg(unsigned t, unsigned l, unsigned prob)
{
  lh_rh_cfg_t cfg;

  cfg.row_bits = 16;
  cfg.t = t;
  cfg.l = l;
  cfg.prob = prob;
  cfg.radius = 1;
  return cfg;
}

static lh_rh_result_t act_full(lh_rh_t *rh, const lh_rh_cfg_t *cfg, int fail_closed,
                               unsigned rank, unsigned row, int mit)
{
  lh_rh_act_t act;
  lh_rh_result_t result;

  act.rank = rank;
  act.bg = 0;
  act.bank = 0;
  act.row = row;
  act.mit = mit;
  act.port = 2;
  now += 10;
  lh_rh_update(rh, cfg, fail_closed, &act, now, &result);
  return result;
}

static lh_rh_result_t act(lh_rh_t *rh, const lh_rh_cfg_t *cfg, unsigned row)
{
  return act_full(rh, cfg, 0, 0, row, 0);
}

/* 24 distinct rows and a 25th, which spills once and frees every count-1 entry */
static unsigned spill_round(lh_rh_t *rh, const lh_rh_cfg_t *cfg, unsigned base)
{
  unsigned events = 0;
  unsigned i;

  for (i = 0; i <= LH_RH_ENTRIES; i++)
    events |= act(rh, cfg, base + i).events;
  return events;
}

static int free_count(const lh_rh_t *rh)
{
  int free_entries = 0;
  int i;

  for (i = 0; i < LH_RH_ENTRIES; i++)
    free_entries += rh->subbank[0].count[i] == 0;
  return free_entries;
}

static void test_lfsr(void)
{
  check(lh_rh_lfsr_step(1) == 3, "lfsr step from 1");
  check(lh_rh_lfsr_step(0x80000000u) == 1, "lfsr step from bit 31");
  check(lh_rh_lfsr_step(0x00200000u) == 0x00400001u, "lfsr step from bit 21");
  check(lh_rh_lfsr_advance(SEED) == 0x98c4f52eu, "lfsr first advance");
  check(lh_rh_lfsr_advance(0x98c4f52eu) == 0x0f76bc19u, "lfsr second advance");
  check(lh_rh_lfsr_advance(0x0f76bc19u) == 0x1cde7b38u, "lfsr third advance");
  check(lh_rh_seed_for(SEED, 0) == SEED, "subchannel 0 seed");
  check(lh_rh_seed_for(SEED, 1) == 0xf4912545u, "subchannel 1 seed");
  check(lh_rh_lfsr_advance(0xf4912545u) == 0x4006f6b1u, "subchannel 1 first advance");
}

static void test_count(void)
{
  lh_rh_t rh;
  lh_rh_cfg_t cfg = make_cfg(8, 4, 0x10000);
  lh_rh_result_t result;
  int i;

  /* eight hits trigger and free the entry */
  lh_rh_init(&rh, 0, SEED);
  for (i = 1; i <= 16; i++) {
    result = act(&rh, &cfg, 0x0123);
    check(result.valid == (i == 8 || i == 16), "hot row triggers on its 8th act");
    if (result.valid)
      check(!result.sample && result.row == 0x0123 && result.bank == 0 && result.port == 2,
            "count trigger fields");
  }
  check(rh.subbank[0].count[0] == 0, "entry freed by the trigger");
  act(&rh, &cfg, 0x0123);
  check(rh.subbank[0].count[0] == 1 && rh.subbank[0].tag[0] == 0x0123, "row enters again");

  /* a row of another sub-bank and bank */
  {
    lh_rh_act_t a = {1, 7, 3, 0xC001, 1, 3};

    lh_rh_update(&rh, &cfg, 0, &a, now += 10, &result);
    i = (int)lh_rh_subbank_index(0, 1, 7, 3, 3);
    check(i == 255 && rh.subbank[i].count[0] == 1 && rh.subbank[i].tag[0] == 0x0001,
          "last sub-bank and tag of a top row");
  }

  /* the estimate adds S */
  cfg = make_cfg(16, 8, 0x10000);
  lh_rh_init(&rh, 0, SEED);
  for (i = 0; i < 10; i++)
    act(&rh, &cfg, 0x0500);
  for (i = 1; i < LH_RH_ENTRIES; i++)
    act(&rh, &cfg, 0x0600 + (unsigned)i);
  result = act(&rh, &cfg, 0x0700);
  check(!result.valid && rh.subbank[0].spill == 1 && rh.subbank[0].count[0] == 9,
        "full miss decrements and spills");
  check(free_count(&rh) == 23, "count-1 entries freed by the spill");
  for (i = 1; i <= 6; i++) {
    result = act(&rh, &cfg, 0x0500);
    check(result.valid == (i == 6), "count 15 plus S 1 reaches T 16");
  }
}

static void test_spill(void)
{
  lh_rh_t rh;
  lh_rh_cfg_t cfg = make_cfg(64, 4, 0);
  unsigned events;
  int round;

  /* four spills reach L */
  lh_rh_init(&rh, 0, SEED);
  for (round = 1; round <= 4; round++) {
    events = spill_round(&rh, &cfg, 0x100 * (unsigned)round);
    check(((events & LH_RH_EV_TO_HEAVY) != 0) == (round == 4), "heavy on the fourth spill");
    check(rh.subbank[0].spill == (unsigned)round, "spill count");
  }
  check(rh.subbank[0].mode == LH_RH_HEAVY, "heavy mode");

  /* heavy holds S */
  events = spill_round(&rh, &cfg, 0x900);
  check(events == 0 && rh.subbank[0].spill == 4, "S held in heavy");

  /* a lowered L on a light sub-bank */
  lh_rh_init(&rh, 0, SEED);
  spill_round(&rh, &cfg, 0x100);
  spill_round(&rh, &cfg, 0x200);
  spill_round(&rh, &cfg, 0x300);
  cfg.l = 2;
  events = act(&rh, &cfg, 0x0042).events;
  check(events == LH_RH_EV_TO_HEAVY && rh.subbank[0].mode == LH_RH_HEAVY &&
        rh.subbank[0].spill == 2, "S above a lowered L enters heavy");
}

static void test_windows(void)
{
  lh_rh_t rh;
  lh_rh_cfg_t cfg = make_cfg(64, 2, 0);
  lh_rh_result_t result;

  /* heavy, one boundary, overlap, one more, light */
  lh_rh_init(&rh, 0, SEED);
  spill_round(&rh, &cfg, 0x100);
  spill_round(&rh, &cfg, 0x200);
  act(&rh, &cfg, 0x0042);
  check(rh.subbank[0].mode == LH_RH_HEAVY, "heavy by spill");
  lh_rh_window_tick(&rh, 1);
  act(&rh, &cfg, 0x0042);
  check(rh.subbank[0].mode == LH_RH_HEAVY && rh.subbank[0].count[0] == 2,
        "a tick of the other rank is no boundary");
  lh_rh_window_tick(&rh, 0);
  result = act(&rh, &cfg, 0x0042);
  check(result.events == LH_RH_EV_HEAVY_WINDOW && rh.subbank[0].mode == LH_RH_OVERLAP &&
        rh.subbank[0].count[0] == 1 && rh.subbank[0].spill == 0, "heavy to overlap");
  lh_rh_window_tick(&rh, 0);
  result = act(&rh, &cfg, 0x0042);
  check(result.events == LH_RH_EV_TO_LIGHT && rh.subbank[0].mode == LH_RH_LIGHT,
        "overlap to light");

  /* two boundaries skip overlap */
  spill_round(&rh, &cfg, 0x100);
  spill_round(&rh, &cfg, 0x200);
  check(rh.subbank[0].mode == LH_RH_HEAVY, "heavy again");
  lh_rh_window_tick(&rh, 0);
  lh_rh_window_tick(&rh, 0);
  lh_rh_window_tick(&rh, 0);
  result = act(&rh, &cfg, 0x0042);
  check(result.events == (LH_RH_EV_HEAVY_WINDOW | LH_RH_EV_TO_LIGHT) &&
        rh.subbank[0].mode == LH_RH_LIGHT, "heavy to light after two boundaries");

  /* overlap reaching L returns to heavy */
  spill_round(&rh, &cfg, 0x100);
  spill_round(&rh, &cfg, 0x200);
  lh_rh_window_tick(&rh, 0);
  act(&rh, &cfg, 0x0042);
  check(rh.subbank[0].mode == LH_RH_OVERLAP, "overlap");
  spill_round(&rh, &cfg, 0x300);
  check(spill_round(&rh, &cfg, 0x400) == LH_RH_EV_TO_HEAVY &&
        rh.subbank[0].mode == LH_RH_HEAVY, "overlap to heavy at L");

  /* fresh heavy after a clear, then the window rules */
  lh_rh_init(&rh, 0, SEED);
  act(&rh, &cfg, 0x0042);
  lh_rh_clear_all(&rh);
  result = act(&rh, &cfg, 0x0043);
  check(result.events == 0 && rh.subbank[0].mode == LH_RH_HEAVY &&
        rh.subbank[0].count[0] == 1 && rh.subbank[0].tag[0] == 0x0043,
        "clear leaves an empty heavy table");
  lh_rh_window_tick(&rh, 0);
  lh_rh_clear_all(&rh);
  lh_rh_window_tick(&rh, 0);
  result = act(&rh, &cfg, 0x0043);
  check(result.events == LH_RH_EV_HEAVY_WINDOW && rh.subbank[0].mode == LH_RH_OVERLAP,
        "fresh heavy with age 1 to overlap");

  /* a fresh light sub-bank ages without events */
  lh_rh_init(&rh, 0, SEED);
  lh_rh_window_tick(&rh, 0);
  result = act(&rh, &cfg, 0x0043);
  check(result.events == 0 && rh.subbank[0].mode == LH_RH_LIGHT, "fresh light ages quietly");
}

static void test_sampling(void)
{
  lh_rh_t rh;
  lh_rh_cfg_t cfg = make_cfg(64, 32, 0x4000);
  lh_rh_result_t result;
  int i;

  /* heavy sub-bank, demand acts sampled at prob */
  lh_rh_init(&rh, 0, SEED);
  lh_rh_clear_all(&rh);
  for (i = 0; i < 64; i++) {
    result = act(&rh, &cfg, 0x2000 + (unsigned)(i % 3));
    check(result.valid == (int)((SAMPLES_PROB_4000 >> i) & 1u) && result.sample == result.valid,
          "heavy sample sequence");
  }

  /* light sub-bank is never sampled, mitigation acts are never sampled */
  lh_rh_init(&rh, 0, SEED);
  for (i = 0; i < 64; i++) {
    result = act(&rh, &cfg, 0x2000 + (unsigned)(i % 3));
    check(!result.valid, "light never sampled");
  }
  lh_rh_init(&rh, 0, SEED);
  lh_rh_clear_all(&rh);
  for (i = 0; i < 64; i++) {
    result = act_full(&rh, &cfg, 0, 0, 0x2000 + (unsigned)(i % 3), 1);
    check(!result.valid, "mitigation act never sampled");
  }
  {
    uint32_t state = SEED;

    for (i = 0; i < 64; i++)
      state = lh_rh_lfsr_advance(state);
    check(rh.lfsr == state, "lfsr advanced by mitigation acts");
  }

  /* failed closed samples light and heavy at the default */
  lh_rh_init(&rh, 0, SEED);
  for (i = 0; i < 64; i++) {
    result = act_full(&rh, &cfg, 1, i & 1, 0x2000 + (unsigned)(i % 3), 0);
    check(result.valid == (int)((SAMPLES_PROB_0800 >> i) & 1u), "fail-closed sample sequence");
  }

  /* a sample leaves the entry, a count trigger with a sample frees it */
  cfg = make_cfg(8, 4, 0x4000);
  lh_rh_init(&rh, 0, SEED);
  lh_rh_clear_all(&rh);
  for (i = 0; i < 8; i++) {
    result = act(&rh, &cfg, 0x0010);
    if (i == 4)
      check(result.valid && result.sample && rh.subbank[0].count[0] == 5,
            "sample leaves the count");
    if (i == 7)
      check(result.valid && !result.sample && rh.subbank[0].count[0] == 0,
            "count trigger wins over a sample");
  }
  check(((SAMPLES_PROB_4000 >> 4) & 1u) && ((SAMPLES_PROB_4000 >> 7) & 1u) == 0,
        "sample positions assumed above");
}

static void test_parity(void)
{
  lh_rh_t rh;
  lh_rh_cfg_t cfg = make_cfg(64, 32, 0x4000);
  lh_rh_act_t a = {0, 0, 0, 0x0010, 0, 1};
  lh_rh_result_t result;

  /* forwarded within three cycles, read from the ram after */
  lh_rh_init(&rh, 0, SEED);
  lh_rh_inject_parity(&rh);
  lh_rh_update(&rh, &cfg, 0, &a, 100, &result);
  lh_rh_update(&rh, &cfg, 0, &a, 103, &result);
  check(result.events == 0 && rh.subbank[0].count[0] == 2, "forwarded word is not checked");
  lh_rh_update(&rh, &cfg, 0, &a, 107, &result);
  check(result.events == 0, "rewritten word is clean");
  lh_rh_inject_parity(&rh);
  lh_rh_update(&rh, &cfg, 0, &a, 110, &result);
  lh_rh_update(&rh, &cfg, 0, &a, 114, &result);
  check(result.events == LH_RH_EV_PARITY && rh.subbank[0].mode == LH_RH_HEAVY &&
        rh.subbank[0].count[0] == 1, "ram word with bad parity");

  /* a parity error drops the age, so no window rule follows */
  lh_rh_inject_parity(&rh);
  lh_rh_update(&rh, &cfg, 0, &a, 116, &result);
  lh_rh_window_tick(&rh, 0);
  lh_rh_update(&rh, &cfg, 0, &a, 118, &result);
  check(result.events == LH_RH_EV_HEAVY_WINDOW && rh.subbank[0].mode == LH_RH_OVERLAP,
        "boundary on a forwarded word");
  lh_rh_inject_parity(&rh);
  lh_rh_update(&rh, &cfg, 0, &a, 119, &result);
  lh_rh_window_tick(&rh, 0);
  lh_rh_update(&rh, &cfg, 0, &a, 125, &result);
  check(result.events == LH_RH_EV_PARITY && rh.subbank[0].mode == LH_RH_HEAVY,
        "parity error after a boundary stays heavy");

  /* a fresh sub-bank ignores the ram word */
  lh_rh_inject_parity(&rh);
  lh_rh_update(&rh, &cfg, 0, &a, 130, &result);
  lh_rh_clear_all(&rh);
  lh_rh_update(&rh, &cfg, 0, &a, 140, &result);
  check(result.events == 0, "fresh state skips the parity check");
}

static void test_pipe(void)
{
  lh_rh_pipe_t pipe;
  lh_rh_inputs_t in;
  lh_rh_outputs_t out;
  int cycle;
  int seen = -1;

  /* eight back-to-back acts to one row, trigger three cycles after the last */
  lh_rh_pipe_reset(&pipe, 0, SEED);
  memset(&in, 0, sizeof(in));
  in.cfg = make_cfg(8, 4, 0x800);
  for (cycle = 0; cycle < 16; cycle++) {
    in.act_valid = cycle < 8;
    in.act_addr = 0x0123u << 7;
    in.act_port = 1;
    lh_rh_pipe_cycle(&pipe, &in, &out);
    if (out.out.valid)
      seen = cycle;
    check(out.idle == (cycle >= 11), "idle after stage d");
  }
  check(seen == 10, "trigger in cycle n+3");

  /* a clear in the stage c cycle discards the update, the trigger stands */
  lh_rh_pipe_reset(&pipe, 0, SEED);
  seen = -1;
  for (cycle = 0; cycle < 16; cycle++) {
    in.act_valid = cycle < 8;
    in.clear_all = cycle == 9;
    lh_rh_pipe_cycle(&pipe, &in, &out);
    if (out.out.valid)
      seen = cycle;
  }
  check(seen == 10 && pipe.rh.subbank[0].state == LH_RH_FRESH_HEAVY, "clear after the trigger");

  /* a tick in the stage c cycle lands after the update */
  lh_rh_pipe_reset(&pipe, 0, SEED);
  in.clear_all = 0;
  for (cycle = 0; cycle < 8; cycle++) {
    in.act_valid = cycle == 0 || cycle == 3;
    in.window_tick = cycle == 2;
    lh_rh_pipe_cycle(&pipe, &in, &out);
  }
  check(pipe.rh.subbank[0].count[0] == 1 && pipe.rh.subbank[0].state == LH_RH_WORD,
        "tick in stage c resets the next act's table");

  /* a clear with a tick in its cycle leaves age 0 */
  lh_rh_pipe_reset(&pipe, 0, SEED);
  in.act_valid = 0;
  in.window_tick = 1;
  in.clear_all = 1;
  lh_rh_pipe_cycle(&pipe, &in, &out);
  check(pipe.rh.subbank[0].age == 0 && pipe.rh.subbank[0].state == LH_RH_FRESH_HEAVY,
        "clear wins over a tick in its cycle");

  /* the act updated in a load cycle uses the loaded seed */
  lh_rh_pipe_reset(&pipe, 0, 0x12345678u);
  in.window_tick = 0;
  in.clear_all = 0;
  for (cycle = 0; cycle < 3; cycle++) {
    in.act_valid = cycle == 0;
    in.lfsr_load = cycle == 2;
    in.seed = SEED;
    lh_rh_pipe_cycle(&pipe, &in, &out);
  }
  check(pipe.rh.lfsr == 0x98c4f52eu, "load, then one advance");
}

static void test_mitigation(void)
{
  lh_mit_t mit;
  lh_rh_cfg_t cfg = make_cfg(8, 4, 0x800);
  lh_rh_result_t trig;
  unsigned row;
  unsigned port;
  unsigned expect[] = {98, 99, 101, 102};
  int i;

  memset(&trig, 0, sizeof(trig));
  trig.valid = 1;
  trig.bank = 5;
  trig.port = 3;

  /* ends of the bank */
  lh_mit_init(&mit);
  trig.row = 0;
  lh_mit_trigger(&mit, &cfg, &trig);
  check(lh_mit_expected(&mit, 5, &row, &port) && row == 1 && port == 3, "row 0 has one victim");
  check(lh_mit_issue(&mit, 5, 1, 10), "victim 1");
  check(!lh_mit_expected(&mit, 5, &row, &port), "range exhausted");
  lh_mit_retire(&mit, 12);
  check(lh_mit_busy(&mit, 5), "held while its act is counted");
  lh_mit_retire(&mit, 13);
  check(!lh_mit_busy(&mit, 5), "retired");
  trig.row = 0xFFFF;
  lh_mit_trigger(&mit, &cfg, &trig);
  check(lh_mit_expected(&mit, 5, &row, &port) && row == 0xFFFE, "top row has one victim");
  lh_mit_issue(&mit, 5, 0xFFFE, 20);
  lh_mit_retire(&mit, 23);

  /* radius 2, ascending, aggressor skipped */
  cfg.radius = 2;
  trig.row = 100;
  lh_mit_trigger(&mit, &cfg, &trig);
  for (i = 0; i < 4; i++)
    check(lh_mit_issue(&mit, 5, expect[i], 30 + i), "radius 2 victims in order");
  lh_mit_retire(&mit, 40);

  /* widened by a trigger of its own act */
  cfg.radius = 1;
  trig.row = 100;
  lh_mit_trigger(&mit, &cfg, &trig);
  lh_mit_issue(&mit, 5, 99, 50);
  trig.row = 99;
  trig.widen = 1;
  lh_mit_trigger(&mit, &cfg, &trig);
  for (i = 98; i <= 101; i++)
    check(lh_mit_issue(&mit, 5, (unsigned)i, 60 + i), "widened range includes the aggressor");
  lh_mit_retire(&mit, 170);
  check(!lh_mit_busy(&mit, 5) && mit.errors == 0, "widened entry retired");

  /* a full queue */
  trig.widen = 0;
  for (i = 0; i < 5; i++)
    lh_mit_trigger(&mit, &cfg, &trig);
  check(mit.errors == 1, "fifth entry overflows");
}

static void test_valid(void)
{
  lh_rh_cfg_t cfg = make_cfg(2048, 512, 0x0800);

  cfg.radius = 1;
  check(lh_rh_cfg_valid(&cfg, SEED, 8192, 0x10000), "reset values are valid");
  cfg.t = 256;
  cfg.l = 128;
  check(lh_rh_cfg_valid(&cfg, SEED, 8192, 0x10000), "prob times t at 2^19");
  cfg.prob = 0x07FF;
  check(!lh_rh_cfg_valid(&cfg, SEED, 8192, 0x10000), "prob times t below 2^19");
  cfg.prob = 0x0800;
  cfg.t = 2048;
  cfg.l = 1025;
  check(!lh_rh_cfg_valid(&cfg, SEED, 8192, 0x10000), "l above t / 2");
  cfg.l = 512;
  check(!lh_rh_cfg_valid(&cfg, 0, 8192, 0x10000), "zero seed");
}

int main(void)
{
  test_lfsr();
  test_count();
  test_spill();
  test_windows();
  test_sampling();
  test_parity();
  test_pipe();
  test_mitigation();
  test_valid();
  printf("%d checks, %d errors\n", checks, errors);
  printf(errors == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return errors != 0;
}
