#ifndef LH_CMODEL_RAS_H
#define LH_CMODEL_RAS_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* outcome of one read burst, also the log type */
#define LH_RAS_CLEAN 0
#define LH_RAS_CE 1
#define LH_RAS_EC 2
#define LH_RAS_UE 3

/* irq_status bits that the model predicts */
#define LH_RAS_IRQ_MASK 0x7003u

/* marks, counters, automatic marking, error log and their irq bits, fed with
   every apb write and every read burst with the cycle in which it is seen at
   the ports, in cycle order, the writes of a cycle before its bursts and the
   bursts in subchannel order. The decode of a burst in cycle t sees every write
   up to cycle t, and its event reaches the registers in cycle t + 3, after the
   writes of that cycle. */
void lh_ras_reset(int reduced);
void lh_ras_apb_write(long long cycle, int addr, int data);
int lh_ras_burst(long long cycle, int sub, int rank, int bg, int bank, int row, int col,
                 int source, const svBitVecVal *burst, svBitVecVal *line, int *device);

/* expected register contents, -1 for a register that the model does not keep.
   These take every event still in flight, so they are read after the bursts stop. */
long long lh_ras_reg(int addr);
int lh_ras_irq(void);
int lh_ras_mark(int sub, int rank);
int lh_ras_counter(int sub, int rank, int device);
int lh_ras_events(void);

#ifdef __cplusplus
}
#endif

#endif
