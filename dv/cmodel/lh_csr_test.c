#include <stdio.h>
#include <string.h>
#include "lh_regs.h"

/* register kinds, as the testbench treats them */
#define KIND_RW "rw"
#define KIND_LOCKED_RW "lrw"
#define KIND_MAP "map"
#define KIND_TIMING "timing"
#define KIND_RO "ro"
#define KIND_WO "wo"
#define KIND_W1C "w1c"
#define KIND_RC "rc"
#define KIND_LOCK "lock"
#define KIND_TRACKER "tracker"

#define BUILD_FULL (2u | (2u << 4) | (32u << 8))
#define BUILD_REDUCED (1u | (1u << 4) | (8u << 8))

typedef struct {
  const char *name;
  unsigned offset;
  const char *kind;
  unsigned reset_full;
  unsigned reset_reduced;
  unsigned mask_full;
  unsigned mask_reduced;
} lh_csr_reg_t;

/* reset values and writable bits from the register map */
static const lh_csr_reg_t regs[] = {
  {"CTRL", LH_REG_CTRL, KIND_RW, 0, 0, LH_CTRL_ENABLE, LH_CTRL_ENABLE},
  {"APPLY", LH_REG_APPLY, KIND_WO, 0, 0, LH_APPLY_MAP | LH_APPLY_TIMING,
   LH_APPLY_MAP | LH_APPLY_TIMING},
  {"LOCK", LH_REG_LOCK, KIND_LOCK, 0, 0, LH_LOCK_LOCK, LH_LOCK_LOCK},
  {"STATUS", LH_REG_STATUS, KIND_RO, 0, LH_STATUS_INIT_DONE1, 0, 0},
  {"IRQ_STATUS", LH_REG_IRQ_STATUS, KIND_W1C, 0, 0, LH_IRQ_ALL, LH_IRQ_ALL},
  {"IRQ_MASK", LH_REG_IRQ_MASK, KIND_RW, LH_IRQ_ALL, LH_IRQ_ALL, LH_IRQ_ALL, LH_IRQ_ALL},
  {"VERSION", LH_REG_VERSION, KIND_RO, LH_VERSION_VALUE, LH_VERSION_VALUE, 0, 0},
  {"BUILD", LH_REG_BUILD, KIND_RO, BUILD_FULL, BUILD_REDUCED, 0, 0},
  {"ECC_CE0", LH_REG_ECC_CE0, KIND_RC, 0, 0, 0, 0},
  {"ECC_UE0", LH_REG_ECC_UE0, KIND_RC, 0, 0, 0, 0},
  {"ECC_CE1", LH_REG_ECC_CE1, KIND_RC, 0, 0, 0, 0},
  {"ECC_UE1", LH_REG_ECC_UE1, KIND_RC, 0, 0, 0, 0},
  {"PHY_ERR0", LH_REG_PHY_ERR0, KIND_RC, 0, 0, 0, 0},
  {"PHY_ERR1", LH_REG_PHY_ERR1, KIND_RC, 0, 0, 0, 0},

  {"MAP_CFG", LH_REG_MAP_CFG, KIND_MAP, LH_MAP_CFG_ROW_BITS(16) | LH_MAP_CFG_TWO_RANKS | LH_MAP_CFG_COL_LOW(3),
   LH_MAP_CFG_ROW_BITS(16) | LH_MAP_CFG_COL_LOW(3),
   LH_MAP_CFG_ROW_BITS(0x1F) | LH_MAP_CFG_TWO_RANKS | LH_MAP_CFG_COL_LOW_MASK,
   LH_MAP_CFG_ROW_BITS(0x1F) | LH_MAP_CFG_TWO_RANKS | LH_MAP_CFG_COL_LOW_MASK},
  {"MAP_XOR0", LH_REG_MAP_XOR0, KIND_MAP, 0, 0, 0xFFFFFFFFu, 0xFFFFFFFFu},
  {"MAP_XOR1", LH_REG_MAP_XOR1, KIND_MAP, 0, 0, 0xFFFFFFFFu, 0xFFFFFFFFu},
  {"MAP_XOR2", LH_REG_MAP_XOR2, KIND_MAP, 0, 0, 0xFFFFFFFFu, 0xFFFFFFFFu},
  {"MAP_XOR3", LH_REG_MAP_XOR3, KIND_MAP, 0, 0, 0xFFFFu, 0xFFFFu},

  {"T_RCD", LH_REG_T_RCD, KIND_TIMING, 5, 5, 0xFFu, 0xFFu},
  {"T_RP", LH_REG_T_RP, KIND_TIMING, 6, 6, 0xFFu, 0xFFu},
  {"T_RAS", LH_REG_T_RAS, KIND_TIMING, 11, 11, 0xFFu, 0xFFu},
  {"T_RC", LH_REG_T_RC, KIND_TIMING, 16, 16, 0xFFu, 0xFFu},
  {"T_RRD_S", LH_REG_T_RRD_S, KIND_TIMING, 1, 1, 0xFFu, 0xFFu},
  {"T_RRD_L", LH_REG_T_RRD_L, KIND_TIMING, 2, 2, 0xFFu, 0xFFu},
  {"T_CCD_S", LH_REG_T_CCD_S, KIND_TIMING, 1, 1, 0xFFu, 0xFFu},
  {"T_CCD_L", LH_REG_T_CCD_L, KIND_TIMING, 2, 2, 0xFFu, 0xFFu},
  {"T_FAW", LH_REG_T_FAW, KIND_TIMING, 4, 4, 0xFFu, 0xFFu},
  {"T_WTR_S", LH_REG_T_WTR_S, KIND_TIMING, 7, 7, 0xFFu, 0xFFu},
  {"T_WTR_L", LH_REG_T_WTR_L, KIND_TIMING, 10, 10, 0xFFu, 0xFFu},
  {"T_RTW", LH_REG_T_RTW, KIND_TIMING, 2, 2, 0xFFu, 0xFFu},
  {"T_RTP", LH_REG_T_RTP, KIND_TIMING, 3, 3, 0xFFu, 0xFFu},
  {"T_WR", LH_REG_T_WR, KIND_TIMING, 17, 17, 0xFFu, 0xFFu},
  {"T_RANK", LH_REG_T_RANK, KIND_TIMING, 2, 2, 0xFFu, 0xFFu},
  {"T_RFC1", LH_REG_T_RFC1, KIND_TIMING, 95, 95, 0x3FFu, 0x3FFu},
  {"T_RFCSB", LH_REG_T_RFCSB, KIND_TIMING, 42, 42, 0x3FFu, 0x3FFu},
  {"T_REFI", LH_REG_T_REFI, KIND_TIMING, 1248, 1248, 0xFFFFu, 0xFFFFu},
  {"T_REFI2", LH_REG_T_REFI2, KIND_TIMING, 624, 624, 0xFFFFu, 0xFFFFu},
  {"REF_CTRL", LH_REG_REF_CTRL, KIND_TIMING,
   LH_REF_CTRL_FGR | LH_REF_CTRL_SB_EN | LH_REF_CTRL_POSTPONE(4) | LH_REF_CTRL_PULLIN(4),
   LH_REF_CTRL_FGR | LH_REF_CTRL_SB_EN | LH_REF_CTRL_POSTPONE(4) | LH_REF_CTRL_PULLIN(4),
   LH_REF_CTRL_FGR | LH_REF_CTRL_SB_EN | LH_REF_CTRL_POSTPONE(0xF) | LH_REF_CTRL_PULLIN(0xF),
   LH_REF_CTRL_FGR | LH_REF_CTRL_SB_EN | LH_REF_CTRL_POSTPONE(0xF) | LH_REF_CTRL_PULLIN(0xF)},
  {"LAT", LH_REG_LAT, KIND_TIMING, LH_LAT(10, 8), LH_LAT(10, 8), LH_LAT(0x3F, 0x3F),
   LH_LAT(0x3F, 0x3F)},

  {"SCHED_WM", LH_REG_SCHED_WM, KIND_RW, LH_SCHED_WM(24, 8), LH_SCHED_WM(24, 8),
   LH_SCHED_WM(0x3F, 0x3F), LH_SCHED_WM(0x3F, 0x3F)},
  {"AGE_CAP", LH_REG_AGE_CAP, KIND_RW, 256, 256, 0xFFFFu, 0xFFFFu},
  {"INS_AGE_CAP", LH_REG_INS_AGE_CAP, KIND_RW, 128, 128, 0xFFFFu, 0xFFFFu},
  {"RANK_RUN", LH_REG_RANK_RUN, KIND_RW, 16, 16, 0xFFu, 0xFFu},
  {"PORT_CAP", LH_REG_PORT_CAP, KIND_RW, LH_PORT_CAP(32, 16), LH_PORT_CAP(32, 16),
   LH_PORT_CAP(0x7F, 0x3F), LH_PORT_CAP(0x7F, 0x3F)},
  {"PAGE", LH_REG_PAGE, KIND_RW, LH_PAGE(0, 64), LH_PAGE(0, 64), LH_PAGE(3, 0xFFFF),
   LH_PAGE(3, 0xFFFF)},
  {"QOS_MAP", LH_REG_QOS_MAP, KIND_RW, 0xFFAA5500u, 0xFFAA5500u, 0xFFFFFFFFu, 0xFFFFFFFFu},
  {"THROTTLE", LH_REG_THROTTLE, KIND_RW, LH_THROTTLE(16, 0), LH_THROTTLE(16, 0),
   LH_THROTTLE(0xFFFF, 0xF), LH_THROTTLE(0xFFFF, 0xF)},

  /* tracker group: listed so that its offsets count as mapped, its behaviour is tested at the top level */
  {"RH_CFG", LH_REG_RH_CFG, KIND_TRACKER, 1, 1, 0x3u, 0x3u},
  {"RH_THRESH", LH_REG_RH_THRESH, KIND_TRACKER, LH_RH_THRESH(LH_RH_T_RESET, LH_RH_L_RESET),
   LH_RH_THRESH(LH_RH_T_RESET, LH_RH_L_RESET),
   LH_RH_THRESH(0x1FFF, 0x1FFF), LH_RH_THRESH(0x1FFF, 0x1FFF)},
  {"RH_PROB", LH_REG_RH_PROB, KIND_TRACKER, 0x800, 0x800, 0xFFFFu, 0xFFFFu},
  {"RH_SEED", LH_REG_RH_SEED, KIND_TRACKER, 0x2545F491u, 0x2545F491u, 0xFFFFFFFFu, 0xFFFFFFFFu},
  {"RH_WINDOW", LH_REG_RH_WINDOW, KIND_TRACKER, 8192, 8192, 0xFFFFu, 0xFFFFu},
  {"METER_IVL", LH_REG_METER_IVL, KIND_TRACKER, 0x10000u, 0x10000u, 0xFFFFFFu, 0xFFFFFFu},
  {"METER_BUDGET", LH_REG_METER_BUDGET, KIND_TRACKER, 0, 0, 0xFFFFu, 0xFFFFu},
  {"RH_STATUS", LH_REG_RH_STATUS, KIND_RO, 0, 0, 0, 0},
  {"RH_INJECT", LH_REG_RH_INJECT, KIND_TRACKER, 0, 0, 0, 0},
  {"RH_MIT_COUNT", LH_REG_RH_MIT_COUNT, KIND_RC, 0, 0, 0, 0},
  {"RH_MIT_SAMPLE", LH_REG_RH_MIT_SAMPLE, KIND_RC, 0, 0, 0, 0},
  {"RH_MIT_ACTS", LH_REG_RH_MIT_ACTS, KIND_RC, 0, 0, 0, 0},
  {"RH_TO_HEAVY", LH_REG_RH_TO_HEAVY, KIND_RC, 0, 0, 0, 0},
  {"RH_HEAVY_WINDOWS", LH_REG_RH_HEAVY_WINDOWS, KIND_RC, 0, 0, 0, 0},
  {"RH_TO_LIGHT", LH_REG_RH_TO_LIGHT, KIND_RC, 0, 0, 0, 0},
  {"RH_ACT_STALLS", LH_REG_RH_ACT_STALLS, KIND_RC, 0, 0, 0, 0},
  {"RH_THROTTLES", LH_REG_RH_THROTTLES, KIND_RC, 0, 0, 0, 0},
  {"RH_PARITY_ERRS", LH_REG_RH_PARITY_ERRS, KIND_RC, 0, 0, 0, 0},

  /* reliability group, rank 1 and subchannel 1 fields are absent in the reduced build */
  {"MARK0", LH_REG_MARK0, KIND_LOCKED_RW, 0, 0, 0xF1F1u, 0xF1u},
  {"MARK1", LH_REG_MARK1, KIND_LOCKED_RW, 0, 0, 0xF1F1u, 0},
  {"MARK_CFG", LH_REG_MARK_CFG, KIND_LOCKED_RW, 0, 0, 0xFFu, 0xFFu},
  {"ECC_EC0", LH_REG_ECC_EC0, KIND_RC, 0, 0, 0, 0},
  {"ECC_EC1", LH_REG_ECC_EC1, KIND_RC, 0, 0, 0, 0},
  {"LOG_STATUS", LH_REG_LOG_STATUS, KIND_W1C, 0, 0, 0x1u, 0x1u},
  {"LOG_FIRST_INFO", LH_REG_LOG_FIRST_INFO, KIND_RO, 0, 0, 0, 0},
  {"LOG_FIRST_ROW", LH_REG_LOG_FIRST_ROW, KIND_RO, 0, 0, 0, 0},
  {"LOG_LATEST_INFO", LH_REG_LOG_LATEST_INFO, KIND_RO, 0, 0, 0, 0},
  {"LOG_LATEST_ROW", LH_REG_LOG_LATEST_ROW, KIND_RO, 0, 0, 0, 0},
  {"SCRUB_CTRL", LH_REG_SCRUB_CTRL, KIND_RW, 0, 0, LH_SCRUB_CTRL_ENABLE, LH_SCRUB_CTRL_ENABLE},
  {"SCRUB_INTERVAL", LH_REG_SCRUB_INTERVAL, KIND_RW, 16384, 16384, 0xFFFFFFu, 0xFFFFFFu},

  /* power group, with no power state and every group clocked in this testbench */
  {"PM_CTRL", LH_REG_PM_CTRL, KIND_RW, 0, 0, 0x3u, 0x3u},
  {"PM_PD_IDLE", LH_REG_PM_PD_IDLE, KIND_RW, 256, 256, 0xFFFFu, 0xFFFFu},
  {"PM_SR_IDLE", LH_REG_PM_SR_IDLE, KIND_RW, 16384, 16384, 0xFFFFFFu, 0xFFFFFFu},
  {"PM_STATUS", LH_REG_PM_STATUS, KIND_RO, 0, 0, 0, 0},
  {"T_PD", LH_REG_T_PD, KIND_LOCKED_RW, 3, 3, 0xFFu, 0xFFu},
  {"T_XP", LH_REG_T_XP, KIND_LOCKED_RW, 3, 3, 0xFFu, 0xFFu},
  {"T_CPDED", LH_REG_T_CPDED, KIND_LOCKED_RW, 2, 2, 0xFFu, 0xFFu},
  {"T_CSL", LH_REG_T_CSL, KIND_LOCKED_RW, 4, 4, 0xFFu, 0xFFu},
  {"T_XS", LH_REG_T_XS, KIND_LOCKED_RW, 98, 98, 0x3FFu, 0x3FFu},
  {"T_XS_DLL", LH_REG_T_XS_DLL, KIND_LOCKED_RW, 256, 256, 0xFFFu, 0xFFFu},
  {"PM_PD_ENTRIES", LH_REG_PM_PD_ENTRIES, KIND_RC, 0, 0, 0, 0},
  {"PM_SR_ENTRIES", LH_REG_PM_SR_ENTRIES, KIND_RC, 0, 0, 0, 0},
  {"PM_PD_CYCLES", LH_REG_PM_PD_CYCLES, KIND_RC, 0, 0, 0, 0},
  {"PM_SR_CYCLES", LH_REG_PM_SR_CYCLES, KIND_RC, 0, 0, 0, 0},
  {"PM_OFF_QUEUE", LH_REG_PM_OFF_QUEUE, KIND_RC, 0, 0, 0, 0},
  {"PM_OFF_SCHED", LH_REG_PM_OFF_SCHED, KIND_RC, 0, 0, 0, 0},
  {"PM_OFF_TRACKER", LH_REG_PM_OFF_TRACKER, KIND_RC, 0, 0, 0, 0},
  {"PM_OFF_ECC", LH_REG_PM_OFF_ECC, KIND_RC, 0, 0, 0, 0},
};

#define REG_COUNT ((int)(sizeof(regs) / sizeof(regs[0])))

/* named field values for the testbench */
#define FIELD(name) {#name, name}
static const struct {
  const char *name;
  unsigned value;
} fields[] = {
  FIELD(LH_CTRL_ENABLE),
  FIELD(LH_APPLY_MAP),
  FIELD(LH_APPLY_TIMING),
  FIELD(LH_LOCK_LOCK),
  FIELD(LH_STATUS_INIT_DONE0),
  FIELD(LH_STATUS_INIT_DONE1),
  FIELD(LH_STATUS_MAP_PENDING),
  FIELD(LH_STATUS_TIMING_PENDING),
  FIELD(LH_STATUS_MAP_REFUSED),
  FIELD(LH_STATUS_TIMING_REFUSED),
  FIELD(LH_STATUS_QUIESCENT),
  FIELD(LH_STATUS_READY),
  FIELD(LH_IRQ_ECC_CE),
  FIELD(LH_IRQ_ECC_UE),
  FIELD(LH_IRQ_PHY_ERR0),
  FIELD(LH_IRQ_PHY_ERR1),
  FIELD(LH_IRQ_APPLY_REFUSED),
  FIELD(LH_IRQ_ECC_EC),
  FIELD(LH_IRQ_MARK_AUTO),
  FIELD(LH_IRQ_LOG_OVERFLOW),
  FIELD(LH_IRQ_SCRUB_PASS),
  FIELD(LH_IRQ_ALL),
  FIELD(LH_MAP_CFG_TWO_RANKS),
  FIELD(LH_MAP_CFG_COL_LOW_MASK),
  FIELD(LH_REF_CTRL_FGR),
  FIELD(LH_REF_CTRL_SB_EN),
  FIELD(LH_VERSION_VALUE),
};

#define FIELD_COUNT ((int)(sizeof(fields) / sizeof(fields[0])))

/* verilator compiles this file as c++, and the dpi names must stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

int lh_csr_reg_count(void)
{
  return REG_COUNT;
}

const char *lh_csr_reg_name(int index)
{
  return regs[index].name;
}

const char *lh_csr_reg_kind(int index)
{
  return regs[index].kind;
}

int lh_csr_reg_offset(int index)
{
  return (int)regs[index].offset;
}

int lh_csr_reg_reset(int index, int reduced)
{
  return (int)(reduced ? regs[index].reset_reduced : regs[index].reset_full);
}

int lh_csr_reg_mask(int index, int reduced)
{
  return (int)(reduced ? regs[index].mask_reduced : regs[index].mask_full);
}

/* offset of a register by its name, -1 if there is none */
int lh_csr_offset(const char *name)
{
  int i;

  for (i = 0; i < REG_COUNT; i++)
    if (strcmp(regs[i].name, name) == 0)
      return (int)regs[i].offset;
  fprintf(stderr, "lh_csr_offset: no register %s\n", name);
  return -1;
}

/* value of a field macro by its name, -1 if there is none */
int lh_csr_field(const char *name)
{
  int i;

  for (i = 0; i < FIELD_COUNT; i++)
    if (strcmp(fields[i].name, name) == 0)
      return (int)fields[i].value;
  fprintf(stderr, "lh_csr_field: no field %s\n", name);
  return -1;
}

int lh_csr_pack_lat(int rl, int wl)
{
  return (int)LH_LAT((unsigned)rl, (unsigned)wl);
}

int lh_csr_pack_ref_ctrl(int fgr, int sb_en, int postpone, int pullin)
{
  return (int)((fgr ? LH_REF_CTRL_FGR : 0u) | (sb_en ? LH_REF_CTRL_SB_EN : 0u) |
               LH_REF_CTRL_POSTPONE((unsigned)postpone) | LH_REF_CTRL_PULLIN((unsigned)pullin));
}

/* the reset COL_LOW, which a sweep of rows and ranks must keep */
int lh_csr_pack_map_cfg(int row_bits, int two_ranks)
{
  return (int)(LH_MAP_CFG_ROW_BITS((unsigned)row_bits) | (two_ranks ? LH_MAP_CFG_TWO_RANKS : 0u) |
               LH_MAP_CFG_COL_LOW(3));
}

#ifdef __cplusplus
}
#endif
