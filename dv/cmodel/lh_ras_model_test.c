#include <stdio.h>
#include <string.h>
#include "lh_regs.h"
#include "lh_cmodel_mem.h"
#include "lh_cmodel_ras.h"

static int failures;
static int checks;
static uint32_t clean[LH_BURST_WORDS];

static void expect(const char *what, long long seen, long long wanted)
{
  checks++;
  if (seen != wanted) {
    failures++;
    printf("FAIL %s: %lld (0x%llx), expected %lld (0x%llx)\n", what, seen, (unsigned long long)seen,
           wanted, (unsigned long long)wanted);
  }
}

/* symbol (codeword, device) of a burst xor mask */
static void flip(uint32_t *burst, int codeword, int device, int mask)
{
  int half;
  int i;

  for (half = 0; half < 2; half++)
    for (i = 0; i < 4; i++)
      if ((mask >> (4 * half + i)) & 1) {
        int bit = (2 * codeword + half) * 40 + device * 4 + i;
        burst[bit / 32] ^= 1u << (bit % 32);
      }
}

/* a burst of the test line with one wrong symbol per listed (codeword, device) */
static int burst_at(long long cycle, int sub, int rank, int errors, const int *codeword,
                    const int *device, int *found)
{
  uint32_t burst[LH_BURST_WORDS];
  uint32_t line[LH_LINE_WORDS];
  int i;

  memcpy(burst, clean, sizeof burst);
  for (i = 0; i < errors; i++)
    flip(burst, codeword[i], device[i], 0x5A);
  return lh_ras_burst(cycle, sub, rank, 3, 2, 0x1234, 77, 0, burst, line, found);
}

static int single(long long cycle, int sub, int rank, int device)
{
  int codeword = 4;
  int found;

  return burst_at(cycle, sub, rank, 1, &codeword, &device, &found);
}

static void outcomes_and_log(void)
{
  int codewords[2] = {1, 6};
  int devices[2] = {2, 7};
  int found;

  lh_ras_reset(0);
  expect("clean burst", burst_at(10, 0, 0, 0, codewords, devices, &found), LH_RAS_CLEAN);
  expect("no event, first record empty", lh_ras_reg(LH_REG_LOG_FIRST_INFO), 0);

  /* type 1, source 0, sub 1, rank 1, device 2, bg 3, bank 2, col 77 */
  expect("corrected", burst_at(20, 1, 1, 1, codewords, devices, &found), LH_RAS_CE);
  expect("corrected device", found, 2);
  expect("first info", lh_ras_reg(LH_REG_LOG_FIRST_INFO), 0x4D023231);
  expect("first row", lh_ras_reg(LH_REG_LOG_FIRST_ROW), 0x1234);
  expect("latest info", lh_ras_reg(LH_REG_LOG_LATEST_INFO), 0x4D023231);
  expect("ECC_CE1", lh_ras_reg(LH_REG_ECC_CE1), 1);
  expect("ECC_CE0", lh_ras_reg(LH_REG_ECC_CE0), 0);
  expect("irq after corrected", lh_ras_irq(), LH_IRQ_ECC_CE);

  /* two devices located is uncorrectable, device 15 without a mark */
  expect("two devices", burst_at(30, 0, 0, 2, codewords, devices, &found), LH_RAS_UE);
  expect("latest after uncorrectable", lh_ras_reg(LH_REG_LOG_LATEST_INFO), 0x4D023F03);
  expect("first kept", lh_ras_reg(LH_REG_LOG_FIRST_INFO), 0x4D023231);
  expect("no overflow after two", lh_ras_reg(LH_REG_LOG_STATUS), 0);

  /* the third event overflows */
  expect("third event", single(40, 0, 0, 5), LH_RAS_CE);
  expect("overflow after three", lh_ras_reg(LH_REG_LOG_STATUS), 1);
  expect("irq with overflow", lh_ras_irq(), LH_IRQ_ECC_CE | LH_IRQ_ECC_UE | LH_IRQ_LOG_OVERFLOW);

  /* a log clear in cycle 50 comes after the event of a burst in cycle 46 and before that of 47 */
  single(46, 0, 0, 8);
  expect("event in the clear cycle", single(47, 0, 1, 9), LH_RAS_CE);
  lh_ras_apb_write(50, LH_REG_LOG_STATUS, 1);
  expect("first after clear", lh_ras_reg(LH_REG_LOG_FIRST_INFO), 0x4D023921);
  expect("one event after clear", lh_ras_reg(LH_REG_LOG_STATUS), 0);

  /* a counter and an irq bit cleared in the event cycle of a burst three cycles earlier */
  single(56, 0, 0, 1);
  expect("event in the counter clear cycle", single(57, 0, 0, 1), LH_RAS_CE);
  lh_ras_apb_write(60, LH_REG_ECC_CE0, 0x5555);
  lh_ras_apb_write(60, LH_REG_IRQ_STATUS, LH_IRQ_ECC_CE);
  expect("counter cleared with an event reads 1", lh_ras_reg(LH_REG_ECC_CE0), 1);
  expect("irq bit set again", lh_ras_irq() & LH_IRQ_ECC_CE, LH_IRQ_ECC_CE);

  /* events of both subchannels in one cycle, subchannel 0 first */
  lh_ras_apb_write(70, LH_REG_LOG_STATUS, 1);
  single(70, 0, 0, 3);
  single(70, 1, 0, 4);
  expect("first of two in a cycle", lh_ras_reg(LH_REG_LOG_FIRST_INFO) & 0x10, 0);
  expect("latest of two in a cycle", lh_ras_reg(LH_REG_LOG_LATEST_INFO) & 0x10, 0x10);
}

static void marks(void)
{
  int codewords[2] = {0, 5};
  int devices[2] = {6, 8};
  int found;

  lh_ras_reset(0);
  lh_ras_apb_write(10, LH_REG_MARK0, LH_MARK(1, 6));
  expect("MARK0 reads back", lh_ras_reg(LH_REG_MARK0), 0x6100);
  expect("mark in force", lh_ras_mark(0, 1), 6);
  expect("marked device wrong", burst_at(10, 0, 1, 1, codewords, devices, &found), LH_RAS_EC);
  expect("erasure-corrected device", found, 6);
  expect("ECC_EC0", lh_ras_reg(LH_REG_ECC_EC0), 1);
  expect("log type 2", lh_ras_reg(LH_REG_LOG_LATEST_INFO) & 0xF03, 0x602);

  /* an erasure and one more wrong symbol, in other codewords or the same one */
  expect("erasure and one more", burst_at(20, 0, 1, 2, codewords, devices, &found), LH_RAS_UE);
  expect("uncorrectable names the mark", lh_ras_reg(LH_REG_LOG_LATEST_INFO) & 0xF03, 0x603);
  codewords[1] = 0;
  expect("erasure and one more in one codeword", burst_at(30, 0, 1, 2, codewords, devices, &found),
         LH_RAS_UE);
  expect("one more error, marked symbol right", burst_at(40, 0, 1, 1, codewords + 1, devices + 1, &found),
         LH_RAS_UE);

  /* the other rank and subchannel are not marked */
  expect("rank 0 unmarked", single(50, 0, 0, 6), LH_RAS_CE);
  expect("subchannel 1 unmarked", single(50, 1, 1, 6), LH_RAS_CE);

  /* device 12 is held but not in force */
  lh_ras_apb_write(60, LH_REG_MARK1, 0xC1);
  expect("MARK1 with device 12", lh_ras_reg(LH_REG_MARK1), 0xC1);
  expect("device 12 not in force", lh_ras_mark(1, 0), -1);
  expect("decoded without a mark", single(60, 1, 0, 3), LH_RAS_CE);

  /* reserved bits read as zero */
  lh_ras_apb_write(70, LH_REG_MARK1, (int)0xFFFFFFFF);
  expect("MARK1 reserved bits", lh_ras_reg(LH_REG_MARK1), 0xF1F1);

  /* LOCK refuses mark writes */
  lh_ras_apb_write(80, LH_REG_LOCK, 1);
  lh_ras_apb_write(81, LH_REG_MARK0, 0);
  lh_ras_apb_write(82, LH_REG_MARK_CFG, 4);
  expect("MARK0 under LOCK", lh_ras_reg(LH_REG_MARK0), 0x6100);
  expect("MARK_CFG under LOCK", lh_ras_reg(LH_REG_MARK_CFG), 0);

  /* reduced build: one subchannel and rank */
  lh_ras_reset(1);
  lh_ras_apb_write(10, LH_REG_MARK0, LH_MARK(0, 2) | LH_MARK(1, 3));
  lh_ras_apb_write(10, LH_REG_MARK1, LH_MARK(0, 4));
  expect("reduced MARK0", lh_ras_reg(LH_REG_MARK0), 0x21);
  expect("reduced MARK1", lh_ras_reg(LH_REG_MARK1), 0);
  expect("reduced erasure", single(20, 0, 0, 2), LH_RAS_EC);
  expect("reduced ECC_EC1", lh_ras_reg(LH_REG_ECC_EC1), 0);
}

static void automatic_marking(void)
{
  int i;

  lh_ras_reset(0);
  lh_ras_apb_write(5, LH_REG_MARK_CFG, 3);

  /* two corrections, then a MARK_CFG rewrite in the event cycle of the third */
  single(10, 0, 1, 4);
  single(20, 0, 1, 4);
  expect("burst three cycles before the MARK_CFG write", single(27, 0, 1, 4), LH_RAS_CE);
  lh_ras_apb_write(30, LH_REG_MARK_CFG, 3);
  expect("not counted", lh_ras_counter(0, 1, 4), 0);
  single(40, 0, 1, 4);
  single(50, 0, 1, 4);
  expect("two after the rewrite", lh_ras_counter(0, 1, 4), 2);
  expect("no mark below the threshold", lh_ras_mark(0, 1), -1);

  /* the third marks, a burst two cycles later is decoded without the mark and one three cycles later with it */
  single(60, 0, 1, 4);
  expect("burst two cycles later", single(62, 0, 1, 4), LH_RAS_CE);
  expect("burst three cycles later", single(63, 0, 1, 4), LH_RAS_EC);
  expect("marked at the threshold", lh_ras_reg(LH_REG_MARK0), 0x4100);
  expect("MARK_AUTO", lh_ras_irq() & LH_IRQ_MARK_AUTO, LH_IRQ_MARK_AUTO);

  /* a mark of device 12 is not in force and is replaced */
  lh_ras_apb_write(110, LH_REG_MARK0, LH_MARK(0, 12) | LH_MARK(1, 4));
  lh_ras_apb_write(120, LH_REG_MARK_CFG, 3);
  for (i = 0; i < 3; i++)
    single(130 + 10 * i, 0, 0, 8);
  expect("device 12 replaced", lh_ras_reg(LH_REG_MARK0), 0x4181);

  /* a mark write in the threshold cycle wins and MARK_AUTO stays clear */
  lh_ras_apb_write(200, LH_REG_IRQ_STATUS, (int)0xFFFFFFFF);
  lh_ras_apb_write(200, LH_REG_MARK_CFG, 2);
  single(210, 1, 0, 5);
  single(217, 1, 0, 5);
  lh_ras_apb_write(220, LH_REG_MARK1, 0);
  expect("no automatic mark beside a write", lh_ras_mark(1, 0), -1);
  expect("no MARK_AUTO beside a write", lh_ras_irq() & LH_IRQ_MARK_AUTO, 0);

  /* a counter stops at 255, and THRESHOLD 0 marks nothing */
  lh_ras_apb_write(230, LH_REG_MARK_CFG, 0);
  for (i = 0; i < 300; i++)
    single(300 + 10 * i, 1, 0, 9);
  expect("counter stops at 255", lh_ras_counter(1, 0, 9), 255);
  expect("threshold 0 marks nothing", lh_ras_mark(1, 0), -1);

  /* counting and marking work under LOCK */
  lh_ras_apb_write(4000, LH_REG_MARK_CFG, 2);
  lh_ras_apb_write(4010, LH_REG_LOCK, 1);
  single(4020, 1, 1, 0);
  single(4030, 1, 1, 0);
  expect("marked under LOCK", lh_ras_mark(1, 1), 0);
}

int main(void)
{
  uint32_t line[LH_LINE_WORDS];
  int i;

  for (i = 0; i < LH_LINE_WORDS; i++)
    line[i] = 0x9E3779B9u * (uint32_t)(i + 1);
  lh_ecc_encode(line, clean);
  outcomes_and_log();
  marks();
  automatic_marking();
  printf("ras model: %d checks, %d failed\n", checks, failures);
  if (failures == 0)
    printf("TEST PASSED\n");
  else
    printf("TEST FAILED\n");
  return failures != 0;
}
