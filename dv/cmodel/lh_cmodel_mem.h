#ifndef LH_CMODEL_MEM_H
#define LH_CMODEL_MEM_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LH_LINE_WORDS 16
#define LH_BURST_WORDS 20

#define LH_ECC_CLEAN 0
#define LH_ECC_CORRECTED 1
#define LH_ECC_UNCORRECTABLE 2

/* rs(10,8) code of the burst layout, 512-bit line and 640-bit burst as 32-bit words */
void lh_ecc_encode_words(const uint32_t *line, uint32_t *burst);
int lh_ecc_classify(const uint32_t *burst);
void lh_ecc_correct_words(const uint32_t *burst, uint32_t *line);
unsigned lh_ecc_symbol(const uint32_t *burst, int codeword, int dev);
void lh_ecc_set_symbol(uint32_t *burst, int codeword, int dev, unsigned v);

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

/* dpi */
void lh_ecc_encode(const svBitVecVal *line, svBitVecVal *burst);
int lh_ecc_check(const svBitVecVal *burst);
void lh_ecc_correct(const svBitVecVal *burst, svBitVecVal *line);

#ifdef __cplusplus
}
#endif

#endif
