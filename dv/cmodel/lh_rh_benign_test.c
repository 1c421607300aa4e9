#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lh_cmodel_map.h"
#include "lh_cmodel_rh.h"
#include "lh_regs.h"

/* DDR5-5120 in the test configuration, a window of 8,192 refreshes of T_REFI */
#define T_REFI 1248
#define T_REFI2 624
#define REFS 8192
#define WINDOW ((int64_t)T_REFI * REFS)
#define CYCLES (2 * WINDOW + WINDOW / 8)
#define SPAN 640000
#define ROW_BITS 16
#define RANKS 2
#define BANK_GROUPS 8
#define BANKS_PER_GROUP 4
#define BANKS_PER_RANK (BANK_GROUPS * BANKS_PER_GROUP)
#define BANKS (RANKS * BANKS_PER_RANK)
#define PORTS 4

/* timing, scheduler and page registers at reset, in cycles */
#define T_RCD 5
#define T_RP 6
#define T_RAS 11
#define T_RC 16
#define T_RRD_S 1
#define T_RRD_L 2
#define T_CCD_L 2
#define T_FAW 4
#define T_WTR_S 7
#define T_WTR_L 10
#define T_RTW 2
#define T_RTP 3
#define T_WR 17
#define T_RANK 2
#define T_RFCSB 42
#define AGE_CAP 256
#define WATERMARK_HIGH 24
#define WATERMARK_LOW 8
#define IDLE_CLOSE 64
#define WRITE_IDLE 16

/* queues of one subchannel and the limits of a port in it */
#define READ_QUEUE 64
#define WRITE_QUEUE 32
#define PORT_READS 32
#define PORT_WRITES 16
#define BANK_READS 4
#define HOLD_SLOTS 4
#define VOQ_DEPTH 64

/* a port's read table of 64 lines and write buffer of 32, half of each in this subchannel */
#define PORT_READ_LINES 32
#define PORT_WRITE_LINES 16
#define BUCKET 4.0

/* generators of the top-level benign modes */
#define HUGE_LINES 32768
#define ARRAY_PAGES 128
#define PAGE_LINES 64
#define HOT_PAGES 65536
#define CACHED_PAGES 2048
#define SKEW 0.99
#define REGION_BURSTS 16384
#define ZIPF_LINES 512

enum { UNIFORM_PEAK, TRIAD, UNIFORM, HOT_PAGES_KIND, HOT_LINES, REGIONS, KINDS };

static const char *kind_name[KINDS] = {"uniform random at one ACT per cycle", "triad", "uniform random",
                                       "zipf hot pages", "zipf hot lines", "sequential regions"};

/* lines of one subchannel per cycle, the block's own figures for each generator */
static const double kind_rate[KINDS] = {1.0, 0.722, 0.711, 0.710, 0.710, 0.986};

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

typedef struct {
  int port;
  int write;
  int bank;
  unsigned rank;
  unsigned bg;
  unsigned row;
  int64_t arrival;
} entry_t;

typedef struct {
  entry_t entry[READ_QUEUE];
  int count;
} queue_t;

typedef struct {
  entry_t entry[VOQ_DEPTH];
  int head;
  int count;
} voq_t;

typedef struct {
  int open_row;
  int64_t act;
  int64_t next_act;
  int64_t next_pre;
  int64_t next_cas;
  int64_t last_cas;
  int64_t refresh_until;
} bank_t;

/* generator state of one port */
typedef struct {
  int64_t step;
  int part;
  int line;
  uint64_t triad_page[3][ARRAY_PAGES];
  uint64_t *hot_page;
  uint64_t hot_line[ZIPF_LINES];
} generator_t;

typedef struct {
  lh_rh_t rh;
  lh_rh_cfg_t cfg;
  lh_map_cfg_t map;
  int kind;
  int64_t cycle;
  int64_t acts;
  int64_t lines;
  int64_t triggers;
  int64_t to_heavy;
  unsigned most_spill;
  int64_t most_subbank_acts;
  int64_t most_row_acts;
  int64_t span_row_acts;
  int64_t span_subbank_acts;
  int64_t *subbank_acts;
  int64_t *row_acts;
  int64_t *span_acts;

  bank_t bank[BANKS];
  int64_t rank_act[RANKS][4];
  int64_t group_act[RANKS][BANK_GROUPS];
  int64_t group_cas[RANKS][BANK_GROUPS];
  queue_t read_queue;
  queue_t write_queue;
  voq_t read_voq[PORTS];
  voq_t write_voq[PORTS];
  entry_t hold[PORTS][HOLD_SLOTS];
  int holds[PORTS];
  int port_reads[PORTS];
  int port_writes[PORTS];
  int port_bank_reads[PORTS][BANKS];
  int outstanding_reads[PORTS];
  int outstanding_writes[PORTS];
  int read_turn;
  int write_turn;
  int write_mode;
  int64_t write_ready_cycle;
  int64_t last_cas;
  int last_cas_write;
  unsigned last_cas_rank;
  unsigned last_cas_bg;
  int refresh_index[RANKS];
  int64_t refresh_next[RANKS];
  double tokens[PORTS];
  int hits[BANKS];

  generator_t gen[PORTS];
  double hot_weight[HOT_PAGES];
  double hot_total;
  double line_weight[ZIPF_LINES];
  uint64_t *frames;
  size_t frame_room;
} run_t;

static unsigned row_slot(unsigned rank, unsigned bg, unsigned bank, unsigned row)
{
  return ((rank * BANK_GROUPS + bg) * BANKS_PER_GROUP + bank) * (1u << ROW_BITS) + row;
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
  memset(run->row_acts, 0, sizeof(int64_t) * BANKS * (1u << ROW_BITS));
  for (i = 0; i < RANKS; i++)
    lh_rh_window_tick(&run->rh, i);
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

  /* the block's recorded span, for the comparison */
  if (run->cycle < SPAN) {
    if (++run->span_acts[slot] > run->span_row_acts)
      run->span_row_acts = run->span_acts[slot];
    if (run->subbank_acts[index] > run->span_subbank_acts)
      run->span_subbank_acts = run->subbank_acts[index];
  }
}

/* a free frame of the given size in lines, anywhere in the capacity */
static uint64_t frame_of(run_t *run, uint64_t lines)
{
  uint64_t frames = lh_map_capacity(&run->map) / lines;
  uint64_t frame;
  size_t i;
  int taken;

  do {
    frame = (rand64() % frames) * lines;
    taken = 0;
    for (i = 0; i < run->frame_room && run->frames[i] != 0; i++)
      if (run->frames[i] == frame + 1) {
        taken = 1;
        break;
      }
  } while (taken);
  return frame;
}

static void frames_clear(run_t *run)
{
  memset(run->frames, 0, sizeof(uint64_t) * run->frame_room);
}

/* the frame list is searched linearly, so the hot pages use a hash of their own */
static uint64_t hot_frame(run_t *run, uint64_t *table, size_t size)
{
  uint64_t frames = lh_map_capacity(&run->map) / PAGE_LINES;
  uint64_t frame;
  size_t slot;

  for (;;) {
    frame = rand64() % frames;
    slot = (size_t)(frame * 0x9E3779B97F4A7C15ull >> 40) % size;
    while (table[slot] != 0 && table[slot] != frame + 1)
      slot = (slot + 1) % size;
    if (table[slot] == 0) {
      table[slot] = frame + 1;
      return frame * PAGE_LINES;
    }
  }
}

static void generators_init(run_t *run)
{
  static uint64_t hot_table[PORTS * HOT_PAGES * 2];
  double total = 0.0;
  size_t used = 0;
  int port;
  int array;
  int k;

  frames_clear(run);
  memset(hot_table, 0, sizeof(hot_table));
  for (k = 0; k < HOT_PAGES; k++) {
    if (k >= CACHED_PAGES)
      total += pow((double)(k + 1), -SKEW);
    run->hot_weight[k] = total;
  }
  run->hot_total = total;
  total = 0.0;
  for (k = 0; k < ZIPF_LINES; k++) {
    total += 1.0 / (double)(k + 1);
    run->line_weight[k] = total;
  }

  for (port = 0; port < PORTS; port++) {
    generator_t *gen = &run->gen[port];

    gen->step = 0;
    gen->part = 0;
    gen->line = 0;
    if (run->kind == TRIAD)
      for (array = 0; array < 3; array++)
        for (k = 0; k < ARRAY_PAGES; k++) {
          gen->triad_page[array][k] = frame_of(run, HUGE_LINES);
          run->frames[used++] = gen->triad_page[array][k] + 1;
        }
    if (run->kind == HOT_PAGES_KIND)
      for (k = 0; k < HOT_PAGES; k++)
        gen->hot_page[k] = hot_frame(run, hot_table, PORTS * HOT_PAGES * 2);
    if (run->kind == HOT_LINES)
      for (k = 0; k < ZIPF_LINES; k++)
        gen->hot_line[k] = rand64() % lh_map_capacity(&run->map);
  }
}

/* next line of a port's generator and whether it is a write */
static uint64_t generate(run_t *run, int port, int *write)
{
  generator_t *gen = &run->gen[port];
  uint64_t line;

  switch (run->kind) {
  case TRIAD: {
    /* read b, read c, write a, 16 lines each at the same offset */
    static const int array_of_part[3] = {1, 2, 0};
    int64_t offset = (gen->step * 16) % HUGE_LINES;
    int64_t page = (gen->step * 16 / HUGE_LINES) % ARRAY_PAGES;

    line = gen->triad_page[array_of_part[gen->part]][page] + (uint64_t)offset + (uint64_t)gen->line;
    *write = gen->part == 2;
    if (++gen->line == 16) {
      gen->line = 0;
      if (++gen->part == 3) {
        gen->part = 0;
        gen->step++;
      }
    }
    return line;
  }
  case UNIFORM:
    *write = gen->step % 3 == 2;
    gen->step++;
    return rand64() % lh_map_capacity(&run->map);
  case HOT_PAGES_KIND: {
    double draw = rand_unit() * run->hot_total;
    int low = CACHED_PAGES;
    int high = HOT_PAGES - 1;

    while (low < high) {
      int middle = (low + high) / 2;

      if (run->hot_weight[middle] < draw)
        low = middle + 1;
      else
        high = middle;
    }
    *write = gen->step % 3 == 2;
    gen->step++;
    return gen->hot_page[low] + rand64() % PAGE_LINES;
  }
  case HOT_LINES: {
    /* 512 lines spread over the whole memory, harmonic weights */
    double draw = rand_unit() * run->line_weight[ZIPF_LINES - 1];
    int low = 0;
    int high = ZIPF_LINES - 1;

    while (low < high) {
      int middle = (low + high) / 2;

      if (run->line_weight[middle] < draw)
        low = middle + 1;
      else
        high = middle;
    }
    *write = gen->step % 3 == 2;
    gen->step++;
    return gen->hot_line[low];
  }
  default:
    /* 1 KiB bursts through the port's own 16 MiB */
    line = (((uint64_t)port << 24) + (uint64_t)(gen->step / 16 % REGION_BURSTS) * 1024 +
            (uint64_t)(gen->step % 16) * 64) /
           64;
    *write = 0;
    gen->step++;
    return line;
  }
}

static int bank_of(unsigned rank, unsigned bg, unsigned bank)
{
  return (int)((rank * BANK_GROUPS + bg) * BANKS_PER_GROUP + bank);
}

/* each port fills its queues at a quarter of the generator's rate, and lines of subchannel 1
   leave for the other queue */
static void fill_ports(run_t *run)
{
  int port;

  for (port = 0; port < PORTS; port++) {
    run->tokens[port] += kind_rate[run->kind] / PORTS;
    if (run->tokens[port] > BUCKET)
      run->tokens[port] = BUCKET;
    while (run->tokens[port] >= 1.0 && run->outstanding_reads[port] < PORT_READ_LINES &&
           run->outstanding_writes[port] < PORT_WRITE_LINES) {
      lh_map_loc_t loc;
      voq_t *voq;
      entry_t *entry;
      int write;
      uint64_t line = generate(run, port, &write);

      lh_map_decode(&run->map, line, &loc);
      if (loc.sub != 0)
        continue;
      voq = write ? &run->write_voq[port] : &run->read_voq[port];
      entry = &voq->entry[(voq->head + voq->count) % VOQ_DEPTH];
      entry->port = port;
      entry->write = write;
      entry->rank = loc.rank;
      entry->bg = loc.bg;
      entry->row = loc.row;
      entry->bank = bank_of(loc.rank, loc.bg, loc.bank);
      voq->count++;
      if (write)
        run->outstanding_writes[port]++;
      else
        run->outstanding_reads[port]++;
      run->tokens[port] -= 1.0;
    }
  }
}

static void enqueue(run_t *run, queue_t *queue, entry_t *entry)
{
  entry->arrival = run->cycle;
  queue->entry[queue->count++] = *entry;
  if (entry->write) {
    run->port_writes[entry->port]++;
  } else {
    run->port_reads[entry->port]++;
    run->port_bank_reads[entry->port][entry->bank]++;
  }
}

/* one read and one write insertion per cycle, ports in turn */
static void insert(run_t *run)
{
  int turn;

  for (turn = 0; turn < PORTS; turn++) {
    int port = (run->read_turn + turn) % PORTS;
    voq_t *voq = &run->read_voq[port];
    int slot;
    int offered = -1;

    /* a head at its bank limit moves to a hold slot */
    if (voq->count > 0 && run->holds[port] < HOLD_SLOTS &&
        run->port_bank_reads[port][voq->entry[voq->head].bank] >= BANK_READS) {
      run->hold[port][run->holds[port]++] = voq->entry[voq->head];
      voq->head = (voq->head + 1) % VOQ_DEPTH;
      voq->count--;
    }
    if (run->read_queue.count >= READ_QUEUE || run->port_reads[port] >= PORT_READS)
      continue;
    for (slot = 0; slot < run->holds[port] && offered < 0; slot++)
      if (run->port_bank_reads[port][run->hold[port][slot].bank] < BANK_READS)
        offered = slot;
    if (offered >= 0) {
      enqueue(run, &run->read_queue, &run->hold[port][offered]);
      memmove(&run->hold[port][offered], &run->hold[port][offered + 1],
              sizeof(entry_t) * (size_t)(run->holds[port] - offered - 1));
      run->holds[port]--;
    } else if (voq->count > 0 && run->port_bank_reads[port][voq->entry[voq->head].bank] < BANK_READS) {
      enqueue(run, &run->read_queue, &voq->entry[voq->head]);
      voq->head = (voq->head + 1) % VOQ_DEPTH;
      voq->count--;
    } else {
      continue;
    }
    run->read_turn = (port + 1) % PORTS;
    break;
  }

  for (turn = 0; turn < PORTS; turn++) {
    int port = (run->write_turn + turn) % PORTS;
    voq_t *voq = &run->write_voq[port];

    if (voq->count == 0 || run->write_queue.count >= WRITE_QUEUE || run->port_writes[port] >= PORT_WRITES)
      continue;
    enqueue(run, &run->write_queue, &voq->entry[voq->head]);
    voq->head = (voq->head + 1) % VOQ_DEPTH;
    voq->count--;
    run->write_turn = (port + 1) % PORTS;
    break;
  }
}

/* queued hits of each bank's open row, in both queues */
static void count_hits(run_t *run)
{
  int i;

  memset(run->hits, 0, sizeof(run->hits));
  for (i = 0; i < run->read_queue.count; i++)
    if (run->bank[run->read_queue.entry[i].bank].open_row == (int)run->read_queue.entry[i].row)
      run->hits[run->read_queue.entry[i].bank]++;
  for (i = 0; i < run->write_queue.count; i++)
    if (run->bank[run->write_queue.entry[i].bank].open_row == (int)run->write_queue.entry[i].row)
      run->hits[run->write_queue.entry[i].bank]++;
}

static int act_allowed(const run_t *run, const entry_t *entry)
{
  const bank_t *bank = &run->bank[entry->bank];
  int64_t now = run->cycle;

  if (bank->open_row >= 0 || bank->next_act > now || bank->refresh_until > now)
    return 0;
  if (now - run->group_act[entry->rank][entry->bg] < T_RRD_L)
    return 0;
  if (now - run->rank_act[entry->rank][3] < T_RRD_S)
    return 0;
  return now - run->rank_act[entry->rank][0] >= T_FAW;
}

static void issue_act(run_t *run, const entry_t *entry)
{
  bank_t *bank = &run->bank[entry->bank];
  int64_t now = run->cycle;

  bank->open_row = (int)entry->row;
  bank->act = now;
  bank->next_cas = now + T_RCD;
  bank->next_pre = now + T_RAS;
  bank->next_act = now + T_RC;
  bank->last_cas = now;
  run->group_act[entry->rank][entry->bg] = now;
  memmove(&run->rank_act[entry->rank][0], &run->rank_act[entry->rank][1], sizeof(int64_t) * 3);
  run->rank_act[entry->rank][3] = now;
  activate(run, entry->rank, entry->bg, (unsigned)entry->bank % BANKS_PER_GROUP, entry->row);
}

static void close_bank(run_t *run, int index, int64_t when)
{
  bank_t *bank = &run->bank[index];

  bank->open_row = -1;
  if (bank->next_act < when + T_RP)
    bank->next_act = when + T_RP;
}

/* oldest entry of a queue that needs a row command and can take one */
static int row_command(run_t *run, queue_t *queue)
{
  int i;

  for (i = 0; i < queue->count; i++) {
    entry_t *entry = &queue->entry[i];
    bank_t *bank = &run->bank[entry->bank];

    if (bank->open_row == (int)entry->row)
      continue;
    if (bank->open_row < 0) {
      if (act_allowed(run, entry)) {
        issue_act(run, entry);
        return 1;
      }
    } else if (run->hits[entry->bank] == 0 && bank->next_pre <= run->cycle) {
      close_bank(run, entry->bank, run->cycle);
      return 1;
    }
  }
  return 0;
}

/* a set of four REFSB per rank and interval, in bank index order */
static int refresh(run_t *run)
{
  int rank;

  for (rank = 0; rank < RANKS; rank++) {
    if (run->cycle < run->refresh_next[rank])
      continue;
    {
      int index = run->refresh_index[rank];
      int group;

      for (group = 0; group < BANK_GROUPS; group++) {
        bank_t *bank = &run->bank[bank_of((unsigned)rank, (unsigned)group, (unsigned)index)];

        /* the bank is closed by the refresh, its PRE not modelled */
        bank->open_row = -1;
        bank->refresh_until = run->cycle + T_RFCSB;
        if (bank->next_act < bank->refresh_until)
          bank->next_act = bank->refresh_until;
      }
      if (++run->refresh_index[rank] == BANKS_PER_GROUP) {
        run->refresh_index[rank] = 0;
        run->refresh_next[rank] += T_REFI2 - (BANKS_PER_GROUP - 1) * T_RFCSB;
      } else {
        run->refresh_next[rank] += T_RFCSB;
      }
    }
    return 1;
  }
  return 0;
}

/* banks left open with no queued hit close after the idle time */
static void idle_close(run_t *run)
{
  int i;

  for (i = 0; i < BANKS; i++) {
    bank_t *bank = &run->bank[i];

    if (bank->open_row >= 0 && run->hits[i] == 0 && run->cycle - bank->last_cas >= IDLE_CLOSE &&
        bank->next_pre <= run->cycle) {
      close_bank(run, i, run->cycle);
      return;
    }
  }
}

static int cas_allowed(const run_t *run, const entry_t *entry)
{
  const bank_t *bank = &run->bank[entry->bank];
  int64_t now = run->cycle;

  if (bank->open_row != (int)entry->row || bank->next_cas > now || bank->refresh_until > now)
    return 0;
  if (now - run->group_cas[entry->rank][entry->bg] < T_CCD_L)
    return 0;
  if (run->last_cas >= 0 && entry->rank != run->last_cas_rank && now - run->last_cas < T_RANK)
    return 0;
  if (entry->write && !run->last_cas_write && now - run->last_cas < T_RTW)
    return 0;
  if (!entry->write && run->last_cas_write && entry->rank == run->last_cas_rank)
    return now - run->last_cas >= (entry->bg == run->last_cas_bg ? T_WTR_L : T_WTR_S);
  return 1;
}

/* aged entries first, then a row hit in another bank group than the last CAS, then the oldest */
static int cas_pick(const run_t *run, const queue_t *queue)
{
  int pick = -1;
  int i;

  for (i = 0; i < queue->count; i++) {
    const entry_t *entry = &queue->entry[i];

    if (!cas_allowed(run, entry))
      continue;
    if (run->cycle - entry->arrival >= AGE_CAP)
      return i;
    if (pick < 0)
      pick = i;
    if (entry->bg != run->last_cas_bg) {
      const entry_t *first = &queue->entry[pick];

      if (first->bg == run->last_cas_bg)
        pick = i;
    }
  }
  return pick;
}

static void issue_cas(run_t *run, queue_t *queue, int index)
{
  entry_t entry = queue->entry[index];
  bank_t *bank = &run->bank[entry.bank];
  int64_t now = run->cycle;
  int64_t pre = now + (entry.write ? T_WR : T_RTP);

  memmove(&queue->entry[index], &queue->entry[index + 1], sizeof(entry_t) * (size_t)(queue->count - index - 1));
  queue->count--;
  if (entry.write) {
    run->port_writes[entry.port]--;
    run->outstanding_writes[entry.port]--;
  } else {
    run->port_reads[entry.port]--;
    run->port_bank_reads[entry.port][entry.bank]--;
    run->outstanding_reads[entry.port]--;
  }
  run->lines++;
  run->last_cas = now;
  run->last_cas_write = entry.write;
  run->last_cas_rank = entry.rank;
  run->last_cas_bg = entry.bg;
  run->group_cas[entry.rank][entry.bg] = now;
  bank->last_cas = now;
  if (bank->next_pre < pre)
    bank->next_pre = pre;

  /* adaptive page: auto-precharge unless another hit to the row is queued */
  run->hits[entry.bank]--;
  if (run->hits[entry.bank] == 0)
    close_bank(run, entry.bank, bank->next_pre);
}

static int oldest_aged(const run_t *run, const queue_t *queue)
{
  return queue->count > 0 && run->cycle - queue->entry[0].arrival >= AGE_CAP;
}

static void column(run_t *run)
{
  queue_t *reads = &run->read_queue;
  queue_t *writes = &run->write_queue;
  int read_pick;
  int write_pick;

  read_pick = cas_pick(run, reads);
  write_pick = cas_pick(run, writes);
  if (write_pick >= 0)
    run->write_ready_cycle = run->cycle;

  /* write mode */
  if (!run->write_mode) {
    if (writes->count >= WATERMARK_HIGH || (reads->count == 0 && writes->count > 0) ||
        oldest_aged(run, writes))
      run->write_mode = 1;
  } else if (writes->count == 0 || (writes->count <= WATERMARK_LOW && reads->count > 0) ||
             oldest_aged(run, reads) ||
             (read_pick >= 0 && run->cycle - run->write_ready_cycle >= WRITE_IDLE)) {
    run->write_mode = 0;
  }

  if (run->write_mode) {
    if (write_pick >= 0)
      issue_cas(run, writes, write_pick);
    else if (read_pick >= 0)
      issue_cas(run, reads, read_pick);
  } else if (read_pick >= 0) {
    issue_cas(run, reads, read_pick);
  }
}

static void schedule(run_t *run)
{
  queue_t *first = run->write_mode ? &run->write_queue : &run->read_queue;
  queue_t *second = run->write_mode ? &run->read_queue : &run->write_queue;

  count_hits(run);
  column(run);
  if (refresh(run))
    return;
  if (row_command(run, first) || row_command(run, second))
    return;
  idle_close(run);
}

static void run_init(run_t *run, int kind)
{
  int i;

  memset(&run->rh, 0, sizeof(run->rh));
  lh_rh_init(&run->rh, 0, 0x2545F491u);
  run->cfg.row_bits = ROW_BITS;
  run->cfg.t = LH_RH_T_RESET;
  run->cfg.l = LH_RH_L_RESET;
  run->cfg.prob = LH_RH_PROB_DEFAULT;
  run->cfg.radius = 1;
  lh_map_cfg_reset(&run->map, 0);
  run->kind = kind;
  run->cycle = 0;
  run->acts = 0;
  run->lines = 0;
  run->triggers = 0;
  run->to_heavy = 0;
  run->most_spill = 0;
  run->most_subbank_acts = 0;
  run->most_row_acts = 0;
  run->span_row_acts = 0;
  run->span_subbank_acts = 0;
  memset(run->subbank_acts, 0, sizeof(int64_t) * LH_RH_SUBBANKS);
  memset(run->row_acts, 0, sizeof(int64_t) * BANKS * (1u << ROW_BITS));
  memset(run->span_acts, 0, sizeof(int64_t) * BANKS * (1u << ROW_BITS));

  memset(run->bank, 0, sizeof(run->bank));
  for (i = 0; i < BANKS; i++) {
    run->bank[i].open_row = -1;
    run->bank[i].last_cas = -IDLE_CLOSE;
  }
  for (i = 0; i < RANKS; i++) {
    int k;

    for (k = 0; k < 4; k++)
      run->rank_act[i][k] = -T_FAW;
    for (k = 0; k < BANK_GROUPS; k++) {
      run->group_act[i][k] = -T_RRD_L;
      run->group_cas[i][k] = -T_CCD_L;
    }
    run->refresh_index[i] = 0;
    run->refresh_next[i] = T_REFI2 + i * (T_REFI2 / 2);
  }
  memset(&run->read_queue, 0, sizeof(run->read_queue));
  memset(&run->write_queue, 0, sizeof(run->write_queue));
  memset(run->read_voq, 0, sizeof(run->read_voq));
  memset(run->write_voq, 0, sizeof(run->write_voq));
  memset(run->holds, 0, sizeof(run->holds));
  memset(run->port_reads, 0, sizeof(run->port_reads));
  memset(run->port_writes, 0, sizeof(run->port_writes));
  memset(run->port_bank_reads, 0, sizeof(run->port_bank_reads));
  memset(run->outstanding_reads, 0, sizeof(run->outstanding_reads));
  memset(run->outstanding_writes, 0, sizeof(run->outstanding_writes));
  run->read_turn = 0;
  run->write_turn = 0;
  run->write_mode = 0;
  run->write_ready_cycle = 0;
  run->last_cas = -T_WTR_L;
  run->last_cas_write = 0;
  run->last_cas_rank = 0;
  run->last_cas_bg = 0;
  memset(run->tokens, 0, sizeof(run->tokens));
  if (kind != UNIFORM_PEAK)
    generators_init(run);
}

static void run_kind(run_t *run)
{
  while (run->cycle < CYCLES) {
    if (run->kind == UNIFORM_PEAK) {
      uint64_t draw = rand64();

      run->lines++;
      activate(run, (unsigned)(draw & 1u), (unsigned)((draw >> 1) & 7u), (unsigned)((draw >> 4) & 3u),
               (unsigned)((draw >> 6) & 0xFFFFu));
    } else {
      fill_ports(run);
      insert(run);
      schedule(run);
    }
    run->cycle++;
    if (run->cycle % WINDOW == 0)
      window_end(run);
  }
}

int main(void)
{
  static run_t run;
  size_t rows = (size_t)BANKS * (1u << ROW_BITS);
  int errors = 0;
  int kind;
  int port;

  run.subbank_acts = calloc(LH_RH_SUBBANKS, sizeof(int64_t));
  run.row_acts = calloc(rows, sizeof(int64_t));
  run.span_acts = calloc(rows, sizeof(int64_t));
  run.frame_room = (size_t)PORTS * 3 * ARRAY_PAGES + 1;
  run.frames = calloc(run.frame_room, sizeof(uint64_t));
  for (port = 0; port < PORTS; port++)
    run.gen[port].hot_page = calloc(HOT_PAGES, sizeof(uint64_t));
  if (!run.subbank_acts || !run.row_acts || !run.span_acts || !run.frames || !run.gen[PORTS - 1].hot_page) {
    printf("ERROR: out of memory\n");
    return 1;
  }

  printf("T %u, L %u, window %lld cycles, %lld cycles per run\n", LH_RH_T_RESET, LH_RH_L_RESET,
         (long long)WINDOW, (long long)CYCLES);
  for (kind = 0; kind < KINDS; kind++) {
    unsigned i;
    int not_light = 0;

    run_init(&run, kind);
    run_kind(&run);
    window_end(&run);
    for (i = 0; i < LH_RH_SUBBANKS; i++)
      if (run.rh.subbank[i].mode != LH_RH_LIGHT)
        not_light++;
    printf("%s: %.1f%% of peak, %lld ACTs, %.3f ACTs per line\n", kind_name[kind],
           100.0 * (double)run.lines / (double)CYCLES, (long long)run.acts,
           run.lines ? (double)run.acts / (double)run.lines : 0.0);
    printf("%s: most ACTs in the first %d cycles %lld of a row and %lld of a sub-bank\n", kind_name[kind], SPAN,
           (long long)run.span_row_acts, (long long)run.span_subbank_acts);
    printf("%s: most ACTs in one window %lld of a row and %lld of a sub-bank, highest S %u, "
           "%lld triggers, %lld entries into HEAVY\n",
           kind_name[kind], (long long)run.most_row_acts, (long long)run.most_subbank_acts, run.most_spill,
           (long long)run.triggers, (long long)run.to_heavy);
    fflush(stdout);
    if (run.triggers != 0 || run.to_heavy != 0 || not_light != 0) {
      errors++;
      printf("ERROR: %s caused %lld triggers and %lld entries into HEAVY, %d sub-banks not LIGHT\n",
             kind_name[kind], (long long)run.triggers, (long long)run.to_heavy, not_light);
    }
  }

  free(run.subbank_acts);
  free(run.row_acts);
  free(run.span_acts);
  free(run.frames);
  for (port = 0; port < PORTS; port++)
    free(run.gen[port].hot_page);
  if (errors == 0)
    printf("TEST PASSED\n");
  else
    printf("TEST FAILED: %d errors\n", errors);
  return errors != 0;
}
