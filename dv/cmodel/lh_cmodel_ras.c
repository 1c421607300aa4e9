#include <limits.h>
#include <string.h>
#include "lh_regs.h"
#include "lh_cmodel_ecc.h"
#include "lh_cmodel_ras.h"

#define SUBS 2
#define RANKS 2
#define COUNT_MAX 255u
#define NEVER (-1LL)
/* a burst at the port in cycle t reaches the registers in cycle t + 3 */
#define EVENT_DELAY 3
#define QUEUE_SIZE 16

typedef struct {
  long long due;
  int outcome;
  int source;
  int sub;
  int rank;
  int device;
  int bg;
  int bank;
  int row;
  int col;
} ras_event_t;

typedef struct {
  int reduced;
  int lock;
  uint32_t mark[SUBS];
  long long mark_write_cycle[SUBS];
  uint32_t threshold;
  long long cfg_write_cycle;
  uint32_t count[SUBS][RANKS][LH_ECC_DEVICES];
  uint32_t ce[SUBS];
  uint32_t ue[SUBS];
  uint32_t ec[SUBS];
  uint32_t irq;
  uint32_t first_info;
  uint32_t first_row;
  uint32_t latest_info;
  uint32_t latest_row;
  int log_count;
  int overflow;
  int events;
  /* decoded bursts whose events have not reached the registers */
  ras_event_t queue[QUEUE_SIZE];
  int queue_head;
  int queue_count;
} ras_state_t;

static ras_state_t ras;

static uint32_t mark_mask(int sub)
{
  if (ras.reduced)
    return sub == 0 ? 0x00F1u : 0;
  return 0xF1F1u;
}

static int mark_in_force(int sub, int rank)
{
  uint32_t value = ras.mark[sub];

  if (!(value & LH_MARK_VALID(rank)))
    return -1;
  if (LH_MARK_DEVICE_OF(value, rank) >= LH_ECC_DEVICES)
    return -1;
  return (int)LH_MARK_DEVICE_OF(value, rank);
}

static void count_up(uint32_t *counter)
{
  if (*counter != 0xFFFFFFFFu)
    (*counter)++;
}

void lh_ras_reset(int reduced)
{
  int s;

  memset(&ras, 0, sizeof ras);
  ras.reduced = reduced;
  ras.cfg_write_cycle = NEVER;
  for (s = 0; s < SUBS; s++)
    ras.mark_write_cycle[s] = NEVER;
}

static void apply_events(long long until);

void lh_ras_apb_write(long long cycle, int addr, int data)
{
  uint32_t value = (uint32_t)data;
  int s;

  /* events of this cycle come after its writes */
  apply_events(cycle - 1);

  switch ((unsigned)addr & 0xFFCu) {
  case LH_REG_LOCK:
    if (value & LH_LOCK_LOCK)
      ras.lock = 1;
    break;
  case LH_REG_IRQ_STATUS:
    ras.irq &= ~value;
    break;
  case LH_REG_ECC_CE0:
    ras.ce[0] = 0;
    break;
  case LH_REG_ECC_UE0:
    ras.ue[0] = 0;
    break;
  case LH_REG_ECC_CE1:
    ras.ce[1] = 0;
    break;
  case LH_REG_ECC_UE1:
    ras.ue[1] = 0;
    break;
  case LH_REG_ECC_EC0:
    ras.ec[0] = 0;
    break;
  case LH_REG_ECC_EC1:
    ras.ec[1] = 0;
    break;
  case LH_REG_MARK0:
  case LH_REG_MARK1:
    if (ras.lock)
      break;
    s = ((unsigned)addr & 0xFFCu) == LH_REG_MARK0 ? 0 : 1;
    ras.mark[s] = value & mark_mask(s);
    ras.mark_write_cycle[s] = cycle;
    break;
  case LH_REG_MARK_CFG:
    if (ras.lock)
      break;
    ras.threshold = LH_MARK_CFG_THRESHOLD(value);
    memset(ras.count, 0, sizeof ras.count);
    ras.cfg_write_cycle = cycle;
    break;
  case LH_REG_LOG_STATUS:
    if (value & LH_LOG_STATUS_OVERFLOW) {
      ras.first_info = 0;
      ras.first_row = 0;
      ras.latest_info = 0;
      ras.latest_row = 0;
      ras.log_count = 0;
      ras.overflow = 0;
    }
    break;
  default:
    break;
  }
}

static void log_event(int type, int source, int sub, int rank, int device, int bg, int bank,
                      int row, int col)
{
  uint32_t info = (uint32_t)type | ((uint32_t)source << 2) | ((uint32_t)sub << 4) |
                  ((uint32_t)rank << 5) | ((uint32_t)device << 8) | ((uint32_t)bg << 12) |
                  ((uint32_t)bank << 16) | ((uint32_t)col << 24);

  if (LH_LOG_TYPE_OF(ras.first_info) == 0) {
    ras.first_info = info;
    ras.first_row = (uint32_t)row & 0xFFFFu;
  }
  ras.latest_info = info;
  ras.latest_row = (uint32_t)row & 0xFFFFu;
  if (ras.log_count < 3)
    ras.log_count++;
  if (ras.log_count == 3 && !ras.overflow) {
    ras.overflow = 1;
    ras.irq |= LH_IRQ_LOG_OVERFLOW;
  }
}

/* one event in its register cycle: counters, interrupt bits, automatic marking and log */
static void apply_event(const ras_event_t *event)
{
  int sub = event->sub;
  int rank = event->rank;

  switch (event->outcome) {
  case LH_RAS_CE:
    count_up(&ras.ce[sub]);
    ras.irq |= LH_IRQ_ECC_CE;
    break;
  case LH_RAS_EC:
    count_up(&ras.ec[sub]);
    ras.irq |= LH_IRQ_ECC_EC;
    break;
  default:
    count_up(&ras.ue[sub]);
    ras.irq |= LH_IRQ_ECC_UE;
    break;
  }

  /* automatic marking counts plain corrections only */
  if (event->outcome == LH_RAS_CE && ras.cfg_write_cycle != event->due) {
    uint32_t *counter = &ras.count[sub][rank][event->device];
    if (*counter < COUNT_MAX)
      (*counter)++;
    if (ras.threshold != 0 && *counter == ras.threshold && mark_in_force(sub, rank) < 0 &&
        ras.mark_write_cycle[sub] != event->due) {
      ras.mark[sub] &= ~(0xF1u << (8 * rank));
      ras.mark[sub] |= LH_MARK(rank, event->device) & mark_mask(sub);
      ras.irq |= LH_IRQ_MARK_AUTO;
    }
  }

  log_event(event->outcome, event->source, sub, rank, event->device, event->bg, event->bank,
            event->row, event->col);
}

static void apply_oldest_event(void)
{
  apply_event(&ras.queue[ras.queue_head]);
  ras.queue_head = (ras.queue_head + 1) % QUEUE_SIZE;
  ras.queue_count--;
}

/* events in the order the block takes them, up to and including cycle until */
static void apply_events(long long until)
{
  while (ras.queue_count > 0 && ras.queue[ras.queue_head].due <= until)
    apply_oldest_event();
}

static void apply_all_events(void)
{
  apply_events(LLONG_MAX);
}

int lh_ras_burst(long long cycle, int sub, int rank, int bg, int bank, int row, int col,
                 int source, const svBitVecVal *burst, svBitVecVal *line, int *device)
{
  ras_event_t *event;
  int marked;
  int status;
  int outcome;
  int found;

  /* the decoder sees the marks of every event up to this cycle */
  apply_events(cycle);
  marked = mark_in_force(sub, rank);

  status = lh_ecc_dpi_decode_marked(burst, line, marked, &found);
  *device = found;
  switch (status) {
  case LH_ECC_CORRECTED:
    outcome = LH_RAS_CE;
    break;
  case LH_ECC_ERASURE_CORRECTED:
    outcome = LH_RAS_EC;
    break;
  case LH_ECC_UNCORRECTABLE:
    outcome = LH_RAS_UE;
    break;
  default:
    return LH_RAS_CLEAN;
  }
  ras.events++;

  /* two bursts a cycle for EVENT_DELAY cycles never fill the queue */
  if (ras.queue_count == QUEUE_SIZE)
    apply_oldest_event();
  event = &ras.queue[(ras.queue_head + ras.queue_count) % QUEUE_SIZE];
  ras.queue_count++;
  event->due = cycle + EVENT_DELAY;
  event->outcome = outcome;
  event->source = source;
  event->sub = sub;
  event->rank = rank;
  if (outcome == LH_RAS_UE)
    event->device = marked >= 0 ? marked : (int)LH_LOG_DEVICE_NONE;
  else
    event->device = found;
  event->bg = bg;
  event->bank = bank;
  event->row = row;
  event->col = col;
  return outcome;
}

long long lh_ras_reg(int addr)
{
  apply_all_events();
  switch ((unsigned)addr & 0xFFCu) {
  case LH_REG_ECC_CE0:
    return ras.ce[0];
  case LH_REG_ECC_UE0:
    return ras.ue[0];
  case LH_REG_ECC_CE1:
    return ras.reduced ? 0 : ras.ce[1];
  case LH_REG_ECC_UE1:
    return ras.reduced ? 0 : ras.ue[1];
  case LH_REG_ECC_EC0:
    return ras.ec[0];
  case LH_REG_ECC_EC1:
    return ras.reduced ? 0 : ras.ec[1];
  case LH_REG_MARK0:
    return ras.mark[0];
  case LH_REG_MARK1:
    return ras.mark[1];
  case LH_REG_MARK_CFG:
    return ras.threshold;
  case LH_REG_LOG_STATUS:
    return ras.overflow;
  case LH_REG_LOG_FIRST_INFO:
    return ras.first_info;
  case LH_REG_LOG_FIRST_ROW:
    return ras.first_row;
  case LH_REG_LOG_LATEST_INFO:
    return ras.latest_info;
  case LH_REG_LOG_LATEST_ROW:
    return ras.latest_row;
  default:
    return -1;
  }
}

int lh_ras_irq(void)
{
  apply_all_events();
  return (int)ras.irq;
}

int lh_ras_mark(int sub, int rank)
{
  apply_all_events();
  return mark_in_force(sub, rank);
}

int lh_ras_counter(int sub, int rank, int device)
{
  apply_all_events();
  return (int)ras.count[sub][rank][device];
}

int lh_ras_events(void)
{
  return ras.events;
}
