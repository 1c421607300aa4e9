#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lh_cmodel_map.h"
#include "lh_cmodel_rh.h"
#include "lh_regs.h"

/* DDR5-5120 in the test configuration, a window of 8,192 refreshes of T_REFI */
#define T_REFI 1248
#define REFS 8192
#define WINDOW ((int64_t)T_REFI * REFS)
#define CYCLES (2 * WINDOW + WINDOW / 8)
#define ROW_BITS 16
#define RANKS 2
#define BANKS_PER_RANK 32
#define PORTS 4

/* the random-bandwidth and sequential figures, in lines per cycle of one subchannel */
#define RANDOM_RATE 0.65
#define SEQUENTIAL_RATE 0.90

#define ZIPF_LINES 512

/* read queue of 64 shared evenly by the four ports, and the reset age cap */
#define QUEUE 64
#define PORT_ENTRIES 16
#define AGE_CAP 256

enum { UNIFORM, UNIFORM_PEAK, SEQUENTIAL, ZIPF, KINDS };

static const char *kind_name[KINDS] = {"uniform random at 65% of peak",
                                       "uniform random at one ACT per cycle",
                                       "sequential at 90% of peak", "zipf hot rows at 65% of peak"};

static uint64_t rng_state = 0x9e3779b97f4a7c15ull;

static uint64_t rand64(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double rand_unit(void)
{
  return (double)(rand64() >> 11) / 9007199254740992.0;
}

/* the subchannel's row state: open row per bank, -1 when closed */
typedef struct {
  lh_rh_t rh;
  lh_rh_cfg_t cfg;
  lh_map_cfg_t map;
  int open_row[RANKS * BANKS_PER_RANK];
  int64_t cycle;
  int64_t acts;
  int64_t triggers;
  int64_t to_heavy;
  unsigned most_spill;
  int64_t most_subbank_acts;
  int64_t most_row_acts;
  int64_t *subbank_acts;
  int64_t *row_acts;
} run_t;

static unsigned row_slot(unsigned rank, unsigned bg, unsigned bank, unsigned row)
{
  return ((rank * 8u + bg) * 4u + bank) * (1u << ROW_BITS) + row;
}

static void run_init(run_t *run)
{
  memset(&run->rh, 0, sizeof(run->rh));
  lh_rh_init(&run->rh, 0, 0x2545F491u);
  run->cfg.row_bits = ROW_BITS;
  run->cfg.t = LH_RH_T_RESET;
  run->cfg.l = LH_RH_L_RESET;
  run->cfg.prob = LH_RH_PROB_DEFAULT;
  run->cfg.radius = 1;
  lh_map_cfg_reset(&run->map, 0);
  memset(run->open_row, 0xff, sizeof(run->open_row));
  run->cycle = 0;
  run->acts = 0;
  run->triggers = 0;
  run->to_heavy = 0;
  run->most_spill = 0;
  run->most_subbank_acts = 0;
  run->most_row_acts = 0;
  memset(run->subbank_acts, 0, sizeof(int64_t) * LH_RH_SUBBANKS);
  memset(run->row_acts, 0, sizeof(int64_t) * RANKS * BANKS_PER_RANK * (1u << ROW_BITS));
}

/* window figures before the boundary clears them */
static void window_end(run_t *run)
{
  unsigned i;

  for (i = 0; i < LH_RH_SUBBANKS; i++) {
    if (run->rh.subbank[i].spill > run->most_spill)
      run->most_spill = run->rh.subbank[i].spill;
    if (run->subbank_acts[i] > run->most_subbank_acts)
      run->most_subbank_acts = run->subbank_acts[i];
  }
  memset(run->subbank_acts, 0, sizeof(int64_t) * LH_RH_SUBBANKS);
  memset(run->row_acts, 0, sizeof(int64_t) * RANKS * BANKS_PER_RANK * (1u << ROW_BITS));
  for (i = 0; i < RANKS; i++)
    lh_rh_window_tick(&run->rh, i);
}

/* one cycle: refresh closes the rank's banks, a boundary ends the window */
static void next_cycle(run_t *run)
{
  run->cycle++;
  if (run->cycle % T_REFI == 0)
    memset(run->open_row, 0xff, sizeof(run->open_row));
  if (run->cycle % WINDOW == 0)
    window_end(run);
}

static void activate(run_t *run, unsigned rank, unsigned bg, unsigned bank, unsigned row)
{
  lh_rh_act_t act;
  lh_rh_result_t result;
  unsigned index;
  unsigned slot;

  act.rank = rank;
  act.bg = bg;
  act.bank = bank;
  act.row = row;
  act.mit = 0;
  act.port = 0;
  lh_rh_update(&run->rh, &run->cfg, 0, &act, run->cycle, &result);
  run->acts++;
  if (result.valid)
    run->triggers++;
  if (result.events & LH_RH_EV_TO_HEAVY)
    run->to_heavy++;

  index = lh_rh_subbank_index(0, rank, bg, bank, lh_rh_row_subbank(row, ROW_BITS));
  if (++run->subbank_acts[index] > run->most_subbank_acts)
    run->most_subbank_acts = run->subbank_acts[index];
  slot = row_slot(rank, bg, bank, row);
  if (++run->row_acts[slot] > run->most_row_acts)
    run->most_row_acts = run->row_acts[slot];
}

/* read queue of subchannel 0, picked as FR-FCFS under the age cap */
typedef struct {
  int port;
  lh_map_loc_t loc;
  int64_t arrival;
} entry_t;

typedef struct {
  entry_t entry[QUEUE];
  int count;
  int per_port[PORTS];
} queue_t;

static void enqueue(queue_t *queue, const run_t *run, int port, uint64_t line)
{
  entry_t *entry = &queue->entry[queue->count++];

  entry->port = port;
  lh_map_decode(&run->map, line, &entry->loc);
  entry->arrival = run->cycle;
  queue->per_port[port]++;
}

static int *open_row_of(run_t *run, const lh_map_loc_t *loc)
{
  return &run->open_row[loc->rank * BANKS_PER_RANK + loc->bg * 4 + loc->bank];
}

/* the oldest entry past the age cap, else the oldest row hit, else the oldest */
static void serve(queue_t *queue, run_t *run)
{
  int pick = -1;
  int i;
  int *open;

  if (queue->count == 0)
    return;
  if (run->cycle - queue->entry[0].arrival >= AGE_CAP)
    pick = 0;
  for (i = 0; i < queue->count && pick < 0; i++)
    if (*open_row_of(run, &queue->entry[i].loc) == (int)queue->entry[i].loc.row)
      pick = i;
  if (pick < 0)
    pick = 0;

  open = open_row_of(run, &queue->entry[pick].loc);
  if (*open != (int)queue->entry[pick].loc.row) {
    activate(run, queue->entry[pick].loc.rank, queue->entry[pick].loc.bg, queue->entry[pick].loc.bank,
             queue->entry[pick].loc.row);
    *open = (int)queue->entry[pick].loc.row;
  }
  queue->per_port[queue->entry[pick].port]--;
  memmove(&queue->entry[pick], &queue->entry[pick + 1], sizeof(entry_t) * (size_t)(queue->count - pick - 1));
  queue->count--;
}

/* next line of a port's sequential stream (1 KiB bursts over 16 MiB) that falls in subchannel 0 */
static uint64_t sequential_line(const run_t *run, int port, uint64_t *index)
{
  lh_map_loc_t loc;
  uint64_t line;

  do {
    line = (((uint64_t)port << 24) + (*index / 16 % 16384) * 1024 + (*index % 16) * 64) / 64;
    (*index)++;
    lh_map_decode(&run->map, line, &loc);
  } while (loc.sub != 0);
  return line;
}

static void run_kind(run_t *run, int kind)
{
  uint64_t capacity = lh_map_capacity(&run->map);
  uint64_t zipf_line[PORTS][ZIPF_LINES];
  double zipf_sum[ZIPF_LINES];
  double total = 0.0;
  uint64_t burst_index[PORTS] = {0, 0, 0, 0};
  static queue_t queue;
  int port;
  int k;

  for (k = 0; k < ZIPF_LINES; k++) {
    total += 1.0 / (double)(k + 1);
    zipf_sum[k] = total;
  }
  for (port = 0; port < PORTS; port++)
    for (k = 0; k < ZIPF_LINES; k++) {
      lh_map_loc_t loc;

      do {
        zipf_line[port][k] = rand64() % capacity;
        lh_map_decode(&run->map, zipf_line[port][k], &loc);
      } while (loc.sub != 0);
    }

  memset(&queue, 0, sizeof(queue));
  while (run->cycle < CYCLES) {
    switch (kind) {
    case UNIFORM:
    case UNIFORM_PEAK:
      if (kind == UNIFORM_PEAK || rand_unit() < RANDOM_RATE) {
        uint64_t draw = rand64();

        activate(run, (unsigned)(draw & 1u), (unsigned)((draw >> 1) & 7u),
                 (unsigned)((draw >> 4) & 3u), (unsigned)((draw >> 6) & 0xFFFFu));
      }
      break;
    case SEQUENTIAL:
      for (port = 0; port < PORTS; port++)
        while (queue.per_port[port] < PORT_ENTRIES)
          enqueue(&queue, run, port, sequential_line(run, port, &burst_index[port]));
      if (rand_unit() < SEQUENTIAL_RATE)
        serve(&queue, run);
      break;
    default:
      for (port = 0; port < PORTS; port++)
        while (queue.per_port[port] < PORT_ENTRIES) {
          double draw = rand_unit() * total;
          int low = 0;
          int high = ZIPF_LINES - 1;

          while (low < high) {
            int middle = (low + high) / 2;

            if (zipf_sum[middle] < draw)
              low = middle + 1;
            else
              high = middle;
          }
          enqueue(&queue, run, port, zipf_line[port][low]);
        }
      if (rand_unit() < RANDOM_RATE)
        serve(&queue, run);
      break;
    }
    next_cycle(run);
  }
}

int main(void)
{
  static run_t run;
  int errors = 0;
  int kind;

  run.subbank_acts = calloc(LH_RH_SUBBANKS, sizeof(int64_t));
  run.row_acts = calloc((size_t)RANKS * BANKS_PER_RANK * (1u << ROW_BITS), sizeof(int64_t));
  if (!run.subbank_acts || !run.row_acts) {
    printf("ERROR: out of memory\n");
    return 1;
  }

  printf("T %u, L %u, window %lld cycles, %lld cycles per run\n", LH_RH_T_RESET, LH_RH_L_RESET,
         (long long)WINDOW, (long long)CYCLES);
  for (kind = 0; kind < KINDS; kind++) {
    unsigned i;
    int not_light = 0;

    run_init(&run);
    run_kind(&run, kind);
    window_end(&run);
    for (i = 0; i < LH_RH_SUBBANKS; i++)
      if (run.rh.subbank[i].mode != LH_RH_LIGHT)
        not_light++;
    printf("%s: %lld ACTs, most in one window %lld of a sub-bank and %lld of a row, "
           "highest S %u, %lld triggers, %lld entries into HEAVY\n",
           kind_name[kind], (long long)run.acts, (long long)run.most_subbank_acts,
           (long long)run.most_row_acts, run.most_spill, (long long)run.triggers,
           (long long)run.to_heavy);
    if (run.triggers != 0 || run.to_heavy != 0 || not_light != 0) {
      errors++;
      printf("ERROR: %s caused %lld triggers and %lld entries into HEAVY, %d sub-banks not LIGHT\n",
             kind_name[kind], (long long)run.triggers, (long long)run.to_heavy, not_light);
    }
  }

  free(run.subbank_acts);
  free(run.row_acts);
  if (errors == 0)
    printf("TEST PASSED\n");
  else
    printf("TEST FAILED: %d errors\n", errors);
  return errors != 0;
}
