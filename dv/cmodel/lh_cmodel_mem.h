#ifndef LH_CMODEL_MEM_H
#define LH_CMODEL_MEM_H

#include <stdint.h>
#include "svdpi.h"
#include "lh_cmodel_ecc.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LH_LINE_WORDS 16
#define LH_BURST_WORDS 20

/* transaction-level memory, per byte of every line that a test touches */
void lh_mem_reset(void);
int lh_mem_write(int port, long long line, const svBitVecVal *data, const svBitVecVal *strb,
                 long long aw_time);
void lh_mem_write_done(int handle, long long b_time, int dropped);
int lh_mem_check_read(int port, int id, long long line, long long ar_time, long long r_time,
                      const svBitVecVal *data, const svBitVecVal *lanes);
int lh_mem_check_line(int port, int id, long long line, long long ar_time, long long r_time,
                      const svBitVecVal *data, const svBitVecVal *lanes);
void lh_mem_poison(long long line, int on);
int lh_mem_poisoned(long long line);
int lh_mem_written(long long line);
int lh_mem_errors(void);

/* dpi, marked is -1 for a rank without a mark in force */
void lh_ecc_encode(const svBitVecVal *line, svBitVecVal *burst);
int lh_ecc_check(const svBitVecVal *burst);
void lh_ecc_correct(const svBitVecVal *burst, svBitVecVal *line);
int lh_ecc_check_marked(const svBitVecVal *burst, int marked);
void lh_ecc_correct_marked(const svBitVecVal *burst, int marked, svBitVecVal *line);

#ifdef __cplusplus
}
#endif

#endif
