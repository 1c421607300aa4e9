#include <stdio.h>
#include <string.h>
#include "lh_cmodel_ecc.h"

/* gf(2^8) with x^8 + x^4 + x^3 + x^2 + 1, alpha = 2 */
#define GF_POLY 0x11D
#define GF_ORDER 255

/* g(x) = (x + 1)(x + alpha) = x^2 + 3x + 2 */
#define GEN_X1 3
#define GEN_X0 2

static uint8_t gf_exp[2 * GF_ORDER];
static int gf_log[256];
static int gf_ready;

static void gf_init(void)
{
  int value = 1;
  int i;

  if (gf_ready)
    return;
  for (i = 0; i < GF_ORDER; i++) {
    gf_exp[i] = (uint8_t)value;
    gf_exp[i + GF_ORDER] = (uint8_t)value;
    gf_log[value] = i;
    value <<= 1;
    if (value & 0x100)
      value ^= GF_POLY;
  }
  gf_log[0] = -1;
  gf_ready = 1;
}

static uint8_t gf_mul(uint8_t a, uint8_t b)
{
  if (a == 0 || b == 0)
    return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

void lh_ecc_encode_codeword(const uint8_t message[LH_ECC_DATA_DEVICES],
                            uint8_t codeword[LH_ECC_DEVICES])
{
  uint8_t high = 0;
  uint8_t low = 0;
  uint8_t feedback;
  int d;

  gf_init();

  /* remainder of m(x) x^2 by g(x), highest power first */
  for (d = 0; d < LH_ECC_DATA_DEVICES; d++) {
    feedback = message[d] ^ high;
    high = low ^ gf_mul(feedback, GEN_X1);
    low = gf_mul(feedback, GEN_X0);
    codeword[d] = message[d];
  }
  codeword[8] = high;
  codeword[9] = low;
}

int lh_ecc_decode_codeword(const uint8_t received[LH_ECC_DEVICES],
                           uint8_t corrected[LH_ECC_DEVICES], int *device)
{
  uint8_t s0 = 0;
  uint8_t s1 = 0;
  int power;
  int d;

  gf_init();
  *device = -1;
  memcpy(corrected, received, LH_ECC_DEVICES);

  /* syndromes at alpha^0 and alpha^1 */
  for (d = 0; d < LH_ECC_DEVICES; d++) {
    s0 ^= received[d];
    s1 = gf_mul(s1, 2) ^ received[d];
  }
  if (s0 == 0 && s1 == 0)
    return LH_ECC_CLEAN;
  if (s0 == 0 || s1 == 0)
    return LH_ECC_UNCORRECTABLE;

  /* one error of value s0 at x^power, where alpha^power = s1 / s0 */
  power = (gf_log[s1] - gf_log[s0] + GF_ORDER) % GF_ORDER;
  if (power >= LH_ECC_DEVICES)
    return LH_ECC_UNCORRECTABLE;
  *device = LH_ECC_DEVICES - 1 - power;
  corrected[*device] ^= s0;
  return LH_ECC_CORRECTED;
}

int lh_ecc_decode_erasure(const uint8_t received[LH_ECC_DEVICES],
                          uint8_t corrected[LH_ECC_DEVICES], int marked)
{
  uint8_t s0 = 0;
  uint8_t s1 = 0;
  int d;

  gf_init();
  memcpy(corrected, received, LH_ECC_DEVICES);
  for (d = 0; d < LH_ECC_DEVICES; d++) {
    s0 ^= received[d];
    s1 = gf_mul(s1, 2) ^ received[d];
  }
  if (s0 == 0 && s1 == 0)
    return LH_ECC_CLEAN;

  /* s0 is the erasure value, s1 must be s0 alpha^(9-p) */
  if (s1 != gf_mul(s0, gf_exp[LH_ECC_DEVICES - 1 - marked]))
    return LH_ECC_UNCORRECTABLE;
  corrected[marked] ^= s0;
  return LH_ECC_CORRECTED;
}

/* codeword k is beats 2k and 2k+1, device d is bits 4d+3:4d of each beat */
uint8_t lh_ecc_burst_symbol(const uint8_t burst[LH_ECC_BURST_BYTES], int codeword,
                            int device)
{
  int shift = (device & 1) * 4;
  uint8_t low = (burst[10 * codeword + device / 2] >> shift) & 0xF;
  uint8_t high = (burst[10 * codeword + 5 + device / 2] >> shift) & 0xF;

  return (uint8_t)(low | (high << 4));
}

void lh_ecc_set_burst_symbol(uint8_t burst[LH_ECC_BURST_BYTES], int codeword, int device,
                             uint8_t symbol)
{
  int shift = (device & 1) * 4;
  uint8_t keep = (uint8_t)~(0xF << shift);
  uint8_t *low = &burst[10 * codeword + device / 2];
  uint8_t *high = &burst[10 * codeword + 5 + device / 2];

  *low = (uint8_t)((*low & keep) | ((symbol & 0xF) << shift));
  *high = (uint8_t)((*high & keep) | ((symbol >> 4) << shift));
}

void lh_ecc_encode_line(const uint8_t line[LH_ECC_LINE_BYTES],
                        uint8_t burst[LH_ECC_BURST_BYTES])
{
  uint8_t codeword[LH_ECC_DEVICES];
  int k;
  int d;

  /* byte j is device j % 8 of codeword j / 8 */
  for (k = 0; k < LH_ECC_CODEWORDS; k++) {
    lh_ecc_encode_codeword(&line[8 * k], codeword);
    for (d = 0; d < LH_ECC_DEVICES; d++)
      lh_ecc_set_burst_symbol(burst, k, d, codeword[d]);
  }
}

int lh_ecc_decode_burst_marked(const uint8_t burst[LH_ECC_BURST_BYTES],
                               uint8_t line[LH_ECC_LINE_BYTES], int marked, int *device)
{
  uint8_t received[LH_ECC_DEVICES];
  uint8_t corrected[LH_ECC_DEVICES];
  int status = LH_ECC_CLEAN;
  int found;
  int k;
  int d;

  *device = -1;
  for (k = 0; k < LH_ECC_CODEWORDS; k++) {
    for (d = 0; d < LH_ECC_DEVICES; d++)
      received[d] = lh_ecc_burst_symbol(burst, k, d);
    if (marked >= 0) {
      switch (lh_ecc_decode_erasure(received, corrected, marked)) {
      case LH_ECC_UNCORRECTABLE:
        status = LH_ECC_UNCORRECTABLE;
        break;
      case LH_ECC_CORRECTED:
        if (status == LH_ECC_CLEAN)
          status = LH_ECC_ERASURE_CORRECTED;
        *device = marked;
        break;
      default:
        break;
      }
      memcpy(&line[8 * k], corrected, LH_ECC_DATA_DEVICES);
      continue;
    }
    switch (lh_ecc_decode_codeword(received, corrected, &found)) {
    case LH_ECC_UNCORRECTABLE:
      status = LH_ECC_UNCORRECTABLE;
      break;
    case LH_ECC_CORRECTED:
      /* every corrected codeword must blame the same device */
      if (*device >= 0 && *device != found)
        status = LH_ECC_UNCORRECTABLE;
      else if (status == LH_ECC_CLEAN)
        status = LH_ECC_CORRECTED;
      *device = found;
      break;
    default:
      break;
    }
    memcpy(&line[8 * k], corrected, LH_ECC_DATA_DEVICES);
  }
  if (status != LH_ECC_CORRECTED && status != LH_ECC_ERASURE_CORRECTED)
    *device = -1;

  /* an uncorrectable burst gives its data symbols as they came */
  if (status == LH_ECC_UNCORRECTABLE) {
    for (k = 0; k < LH_ECC_CODEWORDS; k++)
      for (d = 0; d < LH_ECC_DATA_DEVICES; d++)
        line[8 * k + d] = lh_ecc_burst_symbol(burst, k, d);
  }
  return status;
}

int lh_ecc_decode_burst(const uint8_t burst[LH_ECC_BURST_BYTES],
                        uint8_t line[LH_ECC_LINE_BYTES], int *device)
{
  return lh_ecc_decode_burst_marked(burst, line, -1, device);
}

static void words_to_bytes(const uint32_t *words, uint8_t *bytes, int count)
{
  int i;

  for (i = 0; i < count; i++)
    bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void bytes_to_words(const uint8_t *bytes, uint32_t *words, int count)
{
  int i;

  for (i = 0; i < count / 4; i++)
    words[i] = 0;
  for (i = 0; i < count; i++)
    words[i / 4] |= (uint32_t)bytes[i] << (8 * (i % 4));
}

void lh_ecc_dpi_encode(const uint32_t *line, uint32_t *burst)
{
  uint8_t line_bytes[LH_ECC_LINE_BYTES];
  uint8_t burst_bytes[LH_ECC_BURST_BYTES];

  words_to_bytes(line, line_bytes, LH_ECC_LINE_BYTES);
  lh_ecc_encode_line(line_bytes, burst_bytes);
  bytes_to_words(burst_bytes, burst, LH_ECC_BURST_BYTES);
}

int lh_ecc_dpi_decode_marked(const uint32_t *burst, uint32_t *line, int marked, int *device)
{
  uint8_t line_bytes[LH_ECC_LINE_BYTES];
  uint8_t burst_bytes[LH_ECC_BURST_BYTES];
  int status;

  words_to_bytes(burst, burst_bytes, LH_ECC_BURST_BYTES);
  status = lh_ecc_decode_burst_marked(burst_bytes, line_bytes, marked, device);
  bytes_to_words(line_bytes, line, LH_ECC_LINE_BYTES);
  return status;
}

int lh_ecc_dpi_decode(const uint32_t *burst, uint32_t *line, int *device)
{
  return lh_ecc_dpi_decode_marked(burst, line, -1, device);
}

static int parse_symbols(const char *text, uint8_t *symbols, int count)
{
  unsigned value;
  int i;

  if ((int)strlen(text) != 2 * count)
    return 0;
  for (i = 0; i < count; i++) {
    if (sscanf(text + 2 * i, "%2x", &value) != 1)
      return 0;
    symbols[i] = (uint8_t)value;
  }
  return 1;
}

/* every line is "enc message codeword", "dec received errors decoded", where
   errors is the number of symbols corrected or -1 for uncorrectable, or
   "era marked received outcome decoded" with outcome 0 clean, 1 corrected at
   the marked device and -1 uncorrectable */
int lh_ecc_check_vectors(const char *path)
{
  char text[256];
  char kind[8];
  char first[64];
  char second[64];
  uint8_t message[LH_ECC_DEVICES];
  uint8_t expected[LH_ECC_DEVICES];
  uint8_t computed[LH_ECC_DEVICES];
  int errors;
  int marked;
  int status;
  int device;
  int vectors = 0;
  int mismatches = 0;
  int line_number = 0;
  FILE *file = fopen(path, "r");

  if (!file) {
    printf("ecc vectors: cannot open %s\n", path);
    return -1;
  }
  while (fgets(text, sizeof text, file)) {
    line_number++;
    if (text[0] == '#' || text[0] == '\n')
      continue;
    if (sscanf(text, "%7s %63s %d %63s", kind, first, &errors, second) == 4 &&
        strcmp(kind, "dec") == 0 && parse_symbols(first, message, LH_ECC_DEVICES) &&
        parse_symbols(second, expected, LH_ECC_DEVICES)) {
      status = lh_ecc_decode_codeword(message, computed, &device);
      if (errors < 0 ? status != LH_ECC_UNCORRECTABLE
                     : status == LH_ECC_UNCORRECTABLE ||
                           (status == LH_ECC_CORRECTED) != (errors == 1) ||
                           memcmp(computed, expected, LH_ECC_DEVICES) != 0) {
        if (mismatches < 10)
          printf("ecc vectors line %d: decode gives status %d\n", line_number, status);
        mismatches++;
      }
    } else if (sscanf(text, "%7s %d %63s %d %63s", kind, &marked, first, &errors, second) == 5 &&
               strcmp(kind, "era") == 0 && marked >= 0 && marked < LH_ECC_DEVICES &&
               errors >= -1 && errors <= 1 &&
               parse_symbols(first, message, LH_ECC_DEVICES) &&
               parse_symbols(second, expected, LH_ECC_DEVICES)) {
      status = lh_ecc_decode_erasure(message, computed, marked);
      if (status != (errors < 0 ? LH_ECC_UNCORRECTABLE : errors) ||
          memcmp(computed, expected, LH_ECC_DEVICES) != 0) {
        if (mismatches < 10)
          printf("ecc vectors line %d: erasure decode gives status %d\n", line_number, status);
        mismatches++;
      }
    } else if (sscanf(text, "%7s %63s %63s", kind, first, second) == 3 &&
               strcmp(kind, "enc") == 0 &&
               parse_symbols(first, message, LH_ECC_DATA_DEVICES) &&
               parse_symbols(second, expected, LH_ECC_DEVICES)) {
      lh_ecc_encode_codeword(message, computed);
      if (memcmp(computed, expected, LH_ECC_DEVICES) != 0) {
        if (mismatches < 10)
          printf("ecc vectors line %d: encoder differs\n", line_number);
        mismatches++;
      }
    } else {
      printf("ecc vectors line %d: cannot parse\n", line_number);
      mismatches++;
      continue;
    }
    vectors++;
  }
  fclose(file);
  printf("ecc vectors: %d checked, %d mismatches\n", vectors, mismatches);
  return vectors == 0 ? -1 : mismatches;
}
