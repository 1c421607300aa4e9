#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lh_cmodel_rh.h"
#include "lh_regs.h"
#include "lh_rh_replay.h"

/* the real window at the reset REFS and T_REFI */
#define T_REFI 1248
#define REFS 8192
#define WINDOW ((int64_t)T_REFI * REFS)
#define WINDOWS 2
#define SUBCH 2
#define RANKS 2
#define BANKS 32
#define ROW_BITS 16
#define ROWS (1u << ROW_BITS)
#define ROW_SLOTS ((size_t)SUBCH * RANKS * BANKS * ROWS)
#define SEED_RESET 0x2545F491u
#define OP_ACT 1u
#define HOT_ROWS 5
#define TRIGGERS_SHOWN 8

/* a fresh set of rows per repetition, as a generator that has moved on */
#define ROW_STEP 40503u

static lh_rh_replay_act_t *acts;
static size_t act_count;
static size_t act_room;

void lh_rh_replay_clear(void)
{
  act_count = 0;
}

static void add(const lh_rh_replay_act_t *act)
{
  if (act_count == act_room) {
    act_room = act_room ? 2 * act_room : 65536;
    acts = (lh_rh_replay_act_t *)realloc(acts, act_room * sizeof(*acts));
    if (!acts) {
      printf("ERROR: out of memory for %zu ACTs\n", act_room);
      exit(1);
    }
  }
  acts[act_count++] = *act;
}

void lh_rh_replay_note(int64_t cycle, unsigned sub, unsigned slot, uint64_t word)
{
  lh_rh_replay_act_t act;

  act.cycle = cycle;
  act.sub = sub;
  act.slot = slot;
  act.op = (unsigned)(word & 0xFu);
  act.rank = (unsigned)((word >> 7) & 1u);
  act.bg = (unsigned)((word >> 8) & 7u);
  act.bank = (unsigned)((word >> 11) & 3u);
  act.row = (unsigned)((word >> 13) & 0xFFFFu);
  add(&act);
}

int lh_rh_replay_save(const char *path, int64_t span)
{
  FILE *file = fopen(path, "w");
  size_t i;

  if (!file) {
    printf("ERROR: cannot write %s\n", path);
    return 1;
  }
  fprintf(file, "# span %lld\n# cycle sub slot op rank bg bank row\n", (long long)span);
  for (i = 0; i < act_count; i++)
    fprintf(file, "%lld %u %u %u %u %u %u %u\n", (long long)acts[i].cycle, acts[i].sub, acts[i].slot,
            acts[i].op, acts[i].rank, acts[i].bg, acts[i].bank, acts[i].row);
  return fclose(file) != 0;
}

int lh_rh_replay_load(const char *path, int64_t *span)
{
  FILE *file = fopen(path, "r");
  char line[256];
  long long value;

  if (!file) {
    printf("ERROR: cannot read %s\n", path);
    return 1;
  }
  lh_rh_replay_clear();
  *span = 0;
  while (fgets(line, sizeof(line), file)) {
    lh_rh_replay_act_t act;
    long long cycle;

    if (sscanf(line, "# span %lld", &value) == 1) {
      *span = value;
      continue;
    }
    if (line[0] == '#')
      continue;
    if (sscanf(line, "%lld %u %u %u %u %u %u %u", &cycle, &act.sub, &act.slot, &act.op, &act.rank, &act.bg,
               &act.bank, &act.row) != 8) {
      printf("ERROR: unparsed line in %s: %s", path, line);
      fclose(file);
      return 1;
    }
    act.cycle = cycle;
    add(&act);
  }
  fclose(file);
  if (*span <= 0) {
    printf("ERROR: no span in %s\n", path);
    return 1;
  }
  return 0;
}

static size_t row_slot(unsigned sub, unsigned rank, unsigned bg, unsigned bank, unsigned row)
{
  return (((size_t)(sub * RANKS + rank) * 8u + bg) * 4u + bank) * ROWS + row;
}

static void unpack_slot(size_t slot, unsigned *sub, unsigned *rank, unsigned *bg, unsigned *bank,
                        unsigned *row)
{
  *row = (unsigned)(slot % ROWS);
  slot /= ROWS;
  *bank = (unsigned)(slot % 4u);
  slot /= 4u;
  *bg = (unsigned)(slot % 8u);
  slot /= 8u;
  *rank = (unsigned)(slot % RANKS);
  *sub = (unsigned)(slot / RANKS);
}

static unsigned subbank_of(const lh_rh_replay_act_t *act, unsigned row)
{
  return act->sub * LH_RH_SUBBANKS +
         lh_rh_subbank_index(0, act->rank, act->bg, act->bank, lh_rh_row_subbank(row, ROW_BITS));
}

/* ACTs of the recording alone, scaled from its span to one window */
static int recording_figures(const char *name, int64_t span, uint32_t *row_acts)
{
  int64_t subbank_acts[SUBCH * LH_RH_SUBBANKS];
  int64_t *last = (int64_t *)calloc(ROW_SLOTS, sizeof(int64_t));
  int64_t *gap_sum = (int64_t *)calloc(ROW_SLOTS, sizeof(int64_t));
  int64_t *gap_least = (int64_t *)calloc(ROW_SLOTS, sizeof(int64_t));
  size_t hot[HOT_ROWS];
  int64_t most_subbank = 0;
  double scale = (double)WINDOW / (double)span;
  int errors = 0;
  size_t i;
  int k;

  if (!last || !gap_sum || !gap_least) {
    printf("ERROR: out of memory\n");
    return 1;
  }
  memset(subbank_acts, 0, sizeof(subbank_acts));
  memset(row_acts, 0, ROW_SLOTS * sizeof(uint32_t));
  for (i = 0; i < act_count; i++) {
    const lh_rh_replay_act_t *act = &acts[i];
    size_t slot = row_slot(act->sub, act->rank, act->bg, act->bank, act->row);
    unsigned index = subbank_of(act, act->row);

    if (act->slot != 0 || act->op != OP_ACT || act->sub >= SUBCH || act->cycle < 0 || act->cycle >= span ||
        (i > 0 && act->cycle < acts[i - 1].cycle)) {
      errors++;
      printf("ERROR: ACT %zu at cycle %lld, subchannel %u, slot %u, op %u is not a row-slot ACT of the span\n", i,
             (long long)act->cycle, act->sub, act->slot, act->op);
      continue;
    }
    if (row_acts[slot] > 0) {
      int64_t gap = act->cycle - last[slot];

      gap_sum[slot] += gap;
      if (gap_least[slot] == 0 || gap < gap_least[slot])
        gap_least[slot] = gap;
    }
    last[slot] = act->cycle;
    row_acts[slot]++;
    if (++subbank_acts[index] > most_subbank)
      most_subbank = subbank_acts[index];
  }

  /* the hottest rows, with their reopen gaps */
  for (k = 0; k < HOT_ROWS; k++) {
    hot[k] = ROW_SLOTS;
    for (i = 0; i < ROW_SLOTS; i++) {
      int taken = 0;
      int j;

      for (j = 0; j < k; j++)
        taken |= hot[j] == i;
      if (!taken && row_acts[i] > 0 && (hot[k] == ROW_SLOTS || row_acts[i] > row_acts[hot[k]]))
        hot[k] = i;
    }
  }

  printf("RH %s recording: %zu ACTs in %lld cycles, most of one row %u (%.0f per window), most of one "
         "sub-bank %lld (%.0f per window)\n",
         name, act_count, (long long)span, hot[0] < ROW_SLOTS ? row_acts[hot[0]] : 0u,
         hot[0] < ROW_SLOTS ? row_acts[hot[0]] * scale : 0.0, (long long)most_subbank, most_subbank * scale);
  for (k = 0; k < HOT_ROWS && hot[k] < ROW_SLOTS; k++) {
    unsigned sub, rank, bg, bank, row;
    uint32_t count = row_acts[hot[k]];

    unpack_slot(hot[k], &sub, &rank, &bg, &bank, &row);
    printf("RH %s hot row: subchannel %u rank %u bg %u bank %u row %u, %u ACTs (%.0f per window), gap between "
           "ACTs least %lld mean %.0f cycles\n",
           name, sub, rank, bg, bank, row, count, count * scale, (long long)gap_least[hot[k]],
           count > 1 ? (double)gap_sum[hot[k]] / (count - 1) : 0.0);
  }
  free(last);
  free(gap_sum);
  free(gap_least);
  return errors;
}

typedef struct {
  lh_rh_t rh[SUBCH];
  lh_rh_cfg_t cfg;
  uint32_t *row_acts;
  int64_t subbank_acts[SUBCH * LH_RH_SUBBANKS];
  unsigned most_spill[SUBCH * LH_RH_SUBBANKS];
  int64_t most_row;
  int64_t most_subbank;
  unsigned window_spill;
  int64_t updates;
  int64_t triggers;
  int64_t to_heavy;
  size_t trigger_rows;
} replay_t;

static void window_end(replay_t *run, const char *name, int window)
{
  unsigned sub;
  unsigned rank;

  printf("RH %s window %d: most ACTs of one row %lld, of one sub-bank %lld, highest S %u\n", name, window,
         (long long)run->most_row, (long long)run->most_subbank, run->window_spill);
  memset(run->row_acts, 0, ROW_SLOTS * sizeof(uint32_t));
  memset(run->subbank_acts, 0, sizeof(run->subbank_acts));
  run->most_row = 0;
  run->most_subbank = 0;
  run->window_spill = 0;
  for (sub = 0; sub < SUBCH; sub++)
    for (rank = 0; rank < RANKS; rank++)
      lh_rh_window_tick(&run->rh[sub], rank);
}

int lh_rh_replay_run(const char *name, int move_on, int64_t span)
{
  static replay_t run;
  int64_t repetitions = (WINDOWS * WINDOW + span - 1) / span;
  int64_t r;
  int window = 0;
  int not_light = 0;
  int errors = 0;
  unsigned spill_counts[4] = {0, 0, 0, 0};
  unsigned touched = 0;
  size_t i;

  if (act_count == 0 || span <= 0) {
    printf("ERROR: no ACTs recorded\n");
    return 1;
  }
  memset(&run, 0, sizeof(run));
  run.row_acts = (uint32_t *)calloc(ROW_SLOTS, sizeof(uint32_t));
  if (!run.row_acts) {
    printf("ERROR: out of memory\n");
    return 1;
  }
  errors += recording_figures(name, span, run.row_acts);
  memset(run.row_acts, 0, ROW_SLOTS * sizeof(uint32_t));

  run.cfg.row_bits = ROW_BITS;
  run.cfg.t = LH_RH_T_RESET;
  run.cfg.l = LH_RH_L_RESET;
  run.cfg.prob = LH_RH_PROB_DEFAULT;
  run.cfg.radius = 1;
  for (i = 0; i < SUBCH; i++)
    lh_rh_init(&run.rh[i], 0, lh_rh_seed_for(SEED_RESET, (int)i));

  printf("RH %s replay: %lld repetitions of %lld cycles over %d windows of %lld cycles, rows %s, T %u, L %u\n",
         name, (long long)repetitions, (long long)span, WINDOWS, (long long)WINDOW,
         move_on ? "offset per repetition" : "unchanged", run.cfg.t, run.cfg.l);
  for (r = 0; r < repetitions; r++) {
    unsigned offset = move_on ? (unsigned)((uint64_t)r * ROW_STEP) & (ROWS - 1u) : 0u;

    for (i = 0; i < act_count; i++) {
      const lh_rh_replay_act_t *act = &acts[i];
      int64_t cycle = r * span + act->cycle;
      lh_rh_act_t update;
      lh_rh_result_t result;
      unsigned index;
      size_t slot;

      if (cycle >= WINDOWS * WINDOW)
        break;
      while (cycle >= (window + 1) * WINDOW)
        window_end(&run, name, window++);
      update.rank = act->rank;
      update.bg = act->bg;
      update.bank = act->bank;
      update.row = (act->row + offset) & (ROWS - 1u);
      update.mit = 0;
      update.port = 0;
      lh_rh_update(&run.rh[act->sub], &run.cfg, 0, &update, cycle, &result);
      run.updates++;

      index = subbank_of(act, update.row);
      slot = row_slot(act->sub, act->rank, act->bg, act->bank, update.row);
      if (++run.row_acts[slot] > run.most_row)
        run.most_row = run.row_acts[slot];
      if (++run.subbank_acts[index] > run.most_subbank)
        run.most_subbank = run.subbank_acts[index];
      if (run.rh[act->sub].subbank[index % LH_RH_SUBBANKS].spill > run.most_spill[index])
        run.most_spill[index] = run.rh[act->sub].subbank[index % LH_RH_SUBBANKS].spill;
      if (run.most_spill[index] > run.window_spill)
        run.window_spill = run.most_spill[index];
      if (result.valid) {
        run.triggers++;
        if (run.triggers <= TRIGGERS_SHOWN)
          printf("RH %s trigger at cycle %lld: subchannel %u rank %u bg %u bank %u row %u, %u ACTs of the row "
                 "in this window\n",
                 name, (long long)cycle, act->sub, act->rank, act->bg, act->bank, update.row,
                 run.row_acts[slot]);
      }
      if (result.events & LH_RH_EV_TO_HEAVY)
        run.to_heavy++;
    }
  }
  while (window < WINDOWS)
    window_end(&run, name, window++);

  /* highest S that each sub-bank reached, in quarters of L */
  for (i = 0; i < SUBCH * LH_RH_SUBBANKS; i++) {
    unsigned quarter = run.most_spill[i] * 4u / run.cfg.l;

    if (run.most_spill[i] > 0)
      touched++;
    spill_counts[quarter > 3u ? 3u : quarter]++;
    if (run.rh[i / LH_RH_SUBBANKS].subbank[i % LH_RH_SUBBANKS].mode != LH_RH_LIGHT)
      not_light++;
  }
  printf("RH %s sub-banks by highest S: %u below L/4, %u to L/2, %u to 3L/4, %u at 3L/4 or more (%u with S "
         "above 0)\n",
         name, spill_counts[0], spill_counts[1], spill_counts[2], spill_counts[3], touched);
  printf("RH %s replay: %lld ACTs, %lld triggers, %lld entries into HEAVY, %d sub-banks not LIGHT at the end\n",
         name, (long long)run.updates, (long long)run.triggers, (long long)run.to_heavy, not_light);
  if (run.triggers != 0 || run.to_heavy != 0 || not_light != 0) {
    errors++;
    printf("ERROR benign ACTs of the block trigger the tracker model: %lld triggers, %lld entries into HEAVY\n",
           (long long)run.triggers, (long long)run.to_heavy);
  }
  free(run.row_acts);
  return errors;
}

void tb_benign_acts_reset(void)
{
  lh_rh_replay_clear();
}

void tb_benign_acts_note(long long cycle, int sub, int slot, long long word)
{
  lh_rh_replay_note(cycle, (unsigned)sub, (unsigned)slot, (uint64_t)word);
}

int tb_benign_acts_replay(const char *name, int move_on, long long span, const char *path)
{
  int errors = 0;

  if (path && path[0])
    errors += lh_rh_replay_save(path, span);
  errors += lh_rh_replay_run(name, move_on, span);
  fflush(stdout);
  return errors;
}
