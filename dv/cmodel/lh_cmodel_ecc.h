#ifndef LH_CMODEL_ECC_H
#define LH_CMODEL_ECC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LH_ECC_DEVICES 10
#define LH_ECC_DATA_DEVICES 8
#define LH_ECC_CODEWORDS 8
#define LH_ECC_LINE_BYTES 64
#define LH_ECC_BURST_BYTES 80

/* decode results */
#define LH_ECC_CLEAN 0
#define LH_ECC_CORRECTED 1
#define LH_ECC_UNCORRECTABLE 2
#define LH_ECC_ERASURE_CORRECTED 3

/* one codeword, symbol d from device d (device 0 is the highest power) */
void lh_ecc_encode_codeword(const uint8_t message[LH_ECC_DATA_DEVICES],
                            uint8_t codeword[LH_ECC_DEVICES]);
int lh_ecc_decode_codeword(const uint8_t received[LH_ECC_DEVICES],
                           uint8_t corrected[LH_ECC_DEVICES], int *device);

/* marked device as an erasure, corrected means corrected at the marked device */
int lh_ecc_decode_erasure(const uint8_t received[LH_ECC_DEVICES],
                          uint8_t corrected[LH_ECC_DEVICES], int marked);

/* a burst is 640 bits, bit i in byte i / 8 at bit i % 8 */
uint8_t lh_ecc_burst_symbol(const uint8_t burst[LH_ECC_BURST_BYTES], int codeword,
                            int device);
void lh_ecc_set_burst_symbol(uint8_t burst[LH_ECC_BURST_BYTES], int codeword, int device,
                             uint8_t symbol);
void lh_ecc_encode_line(const uint8_t line[LH_ECC_LINE_BYTES],
                        uint8_t burst[LH_ECC_BURST_BYTES]);
int lh_ecc_decode_burst(const uint8_t burst[LH_ECC_BURST_BYTES],
                        uint8_t line[LH_ECC_LINE_BYTES], int *device);

/* marked is -1 without a mark in force, an erasure decode gives erasure-corrected */
int lh_ecc_decode_burst_marked(const uint8_t burst[LH_ECC_BURST_BYTES],
                               uint8_t line[LH_ECC_LINE_BYTES], int marked, int *device);

/* dpi-c, vectors as packed 32-bit words with bit 0 in word 0 */
void lh_ecc_dpi_encode(const uint32_t *line, uint32_t *burst);
int lh_ecc_dpi_decode(const uint32_t *burst, uint32_t *line, int *device);
int lh_ecc_dpi_decode_marked(const uint32_t *burst, uint32_t *line, int marked, int *device);
int lh_ecc_check_vectors(const char *path);

#ifdef __cplusplus
}
#endif

#endif
