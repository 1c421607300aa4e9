#include <string.h>
#include "lh_regs.h"
#include "lh_cmodel_ecc.h"
#include "lh_cmodel_ras.h"

#define SUBS 2
#define RANKS 2
#define COUNT_MAX 255u
#define NEVER (-1LL)

typedef struct {
  int reduced;
  int lock;
  uint32_t mark[SUBS];
  long long mark_write_cycle[SUBS];
  /* decode keeps the old mark until an automatic mark's third cycle */
  int pending[SUBS][RANKS];
  int pending_old[SUBS][RANKS];
  long long pending_due[SUBS][RANKS];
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
  int ambiguous;
  int events;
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
  int r;

  memset(&ras, 0, sizeof ras);
  ras.reduced = reduced;
  ras.cfg_write_cycle = NEVER;
  for (s = 0; s < SUBS; s++) {
    ras.mark_write_cycle[s] = NEVER;
    for (r = 0; r < RANKS; r++)
      ras.pending_old[s][r] = -1;
  }
}

void lh_ras_apb_write(long long cycle, int addr, int data)
{
  uint32_t value = (uint32_t)data;
  int s;
  int r;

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
    for (r = 0; r < RANKS; r++)
      ras.pending[s][r] = 0;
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

int lh_ras_burst(long long cycle, int sub, int rank, int bg, int bank, int row, int col,
                 int source, const svBitVecVal *burst, svBitVecVal *line, int *device)
{
  uint32_t other[LH_ECC_LINE_BYTES / 4];
  int marked = mark_in_force(sub, rank);
  int status;
  int outcome;
  int found;
  int log_device;

  /* a burst one or two cycles after an automatic mark may see either mark */
  if (ras.pending[sub][rank]) {
    if (cycle < ras.pending_due[sub][rank]) {
      int other_device;
      int old_status = lh_ecc_dpi_decode_marked(burst, other, ras.pending_old[sub][rank],
                                                &other_device);
      if (old_status != lh_ecc_dpi_decode_marked(burst, other, marked, &other_device))
        ras.ambiguous++;
      marked = ras.pending_old[sub][rank];
    } else {
      ras.pending[sub][rank] = 0;
    }
  }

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

  switch (outcome) {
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
  if (outcome == LH_RAS_CE && ras.cfg_write_cycle != cycle) {
    uint32_t *counter = &ras.count[sub][rank][found];
    if (*counter < COUNT_MAX)
      (*counter)++;
    if (ras.threshold != 0 && *counter == ras.threshold && mark_in_force(sub, rank) < 0 &&
        ras.mark_write_cycle[sub] != cycle) {
      ras.mark[sub] &= ~(0xF1u << (8 * rank));
      ras.mark[sub] |= LH_MARK(rank, found) & mark_mask(sub);
      ras.pending[sub][rank] = 1;
      ras.pending_old[sub][rank] = marked;
      ras.pending_due[sub][rank] = cycle + 3;
      ras.irq |= LH_IRQ_MARK_AUTO;
    }
  }

  if (outcome == LH_RAS_UE)
    log_device = marked >= 0 ? marked : (int)LH_LOG_DEVICE_NONE;
  else
    log_device = found;
  log_event(outcome, source, sub, rank, log_device, bg, bank, row, col);
  return outcome;
}

long long lh_ras_reg(int addr)
{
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
  return (int)ras.irq;
}

int lh_ras_mark(int sub, int rank)
{
  return mark_in_force(sub, rank);
}

int lh_ras_counter(int sub, int rank, int device)
{
  return (int)ras.count[sub][rank][device];
}

int lh_ras_ambiguous(void)
{
  return ras.ambiguous;
}

int lh_ras_events(void)
{
  return ras.events;
}
