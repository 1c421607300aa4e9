#ifndef LH_REGS_H
#define LH_REGS_H

/* lehira-dmc register map, byte offsets from the apb base */

#define LH_REG_CTRL 0x000u
#define LH_REG_APPLY 0x004u
#define LH_REG_LOCK 0x008u
#define LH_REG_STATUS 0x00Cu
#define LH_REG_IRQ_STATUS 0x010u
#define LH_REG_IRQ_MASK 0x014u
#define LH_REG_VERSION 0x018u
#define LH_REG_BUILD 0x01Cu
#define LH_REG_ECC_CE0 0x020u
#define LH_REG_ECC_UE0 0x024u
#define LH_REG_ECC_CE1 0x028u
#define LH_REG_ECC_UE1 0x02Cu
#define LH_REG_PHY_ERR0 0x030u
#define LH_REG_PHY_ERR1 0x034u

#define LH_REG_MAP_CFG 0x040u
#define LH_REG_MAP_XOR0 0x044u
#define LH_REG_MAP_XOR1 0x048u
#define LH_REG_MAP_XOR2 0x04Cu
#define LH_REG_MAP_XOR3 0x050u

#define LH_REG_T_RCD 0x080u
#define LH_REG_T_RP 0x084u
#define LH_REG_T_RAS 0x088u
#define LH_REG_T_RC 0x08Cu
#define LH_REG_T_RRD_S 0x090u
#define LH_REG_T_RRD_L 0x094u
#define LH_REG_T_CCD_S 0x098u
#define LH_REG_T_CCD_L 0x09Cu
#define LH_REG_T_FAW 0x0A0u
#define LH_REG_T_WTR_S 0x0A4u
#define LH_REG_T_WTR_L 0x0A8u
#define LH_REG_T_RTW 0x0ACu
#define LH_REG_T_RTP 0x0B0u
#define LH_REG_T_WR 0x0B4u
#define LH_REG_T_RANK 0x0B8u
#define LH_REG_T_RFC1 0x0BCu
#define LH_REG_T_RFCSB 0x0C0u
#define LH_REG_T_REFI 0x0C4u
#define LH_REG_T_REFI2 0x0C8u
#define LH_REG_REF_CTRL 0x0CCu
#define LH_REG_LAT 0x0D0u

#define LH_REG_SCHED_WM 0x100u
#define LH_REG_AGE_CAP 0x104u
#define LH_REG_INS_AGE_CAP 0x108u
#define LH_REG_RANK_RUN 0x10Cu
#define LH_REG_PORT_CAP 0x110u
#define LH_REG_PAGE 0x114u
#define LH_REG_QOS_MAP 0x118u
#define LH_REG_THROTTLE 0x11Cu

#define LH_REG_RH_CFG 0x140u
#define LH_REG_RH_THRESH 0x144u
#define LH_REG_RH_PROB 0x148u
#define LH_REG_RH_SEED 0x14Cu
#define LH_REG_RH_WINDOW 0x150u
#define LH_REG_METER_IVL 0x154u
#define LH_REG_METER_BUDGET 0x158u
#define LH_REG_RH_STATUS 0x160u
#define LH_REG_RH_INJECT 0x164u
#define LH_REG_RH_MIT_COUNT 0x180u
#define LH_REG_RH_MIT_SAMPLE 0x184u
#define LH_REG_RH_MIT_ACTS 0x188u
#define LH_REG_RH_TO_HEAVY 0x18Cu
#define LH_REG_RH_HEAVY_WINDOWS 0x190u
#define LH_REG_RH_TO_LIGHT 0x194u
#define LH_REG_RH_ACT_STALLS 0x198u
#define LH_REG_RH_THROTTLES 0x19Cu
#define LH_REG_RH_PARITY_ERRS 0x1A0u
#define LH_REG_MARK0 0x200u
#define LH_REG_MARK1 0x204u
#define LH_REG_MARK_CFG 0x208u
#define LH_REG_ECC_EC0 0x20Cu
#define LH_REG_ECC_EC1 0x210u
#define LH_REG_LOG_STATUS 0x214u
#define LH_REG_LOG_FIRST_INFO 0x220u
#define LH_REG_LOG_FIRST_ROW 0x224u
#define LH_REG_LOG_LATEST_INFO 0x228u
#define LH_REG_LOG_LATEST_ROW 0x22Cu
#define LH_REG_SCRUB_CTRL 0x240u
#define LH_REG_SCRUB_INTERVAL 0x244u
#define LH_REG_PM_CTRL 0x280u
#define LH_REG_PM_PD_IDLE 0x284u
#define LH_REG_PM_SR_IDLE 0x288u
#define LH_REG_PM_STATUS 0x28Cu
#define LH_REG_T_PD 0x290u
#define LH_REG_T_XP 0x294u
#define LH_REG_T_CPDED 0x298u
#define LH_REG_T_CSL 0x29Cu
#define LH_REG_T_XS 0x2A0u
#define LH_REG_T_XS_DLL 0x2A4u
#define LH_REG_PM_PD_ENTRIES 0x2C0u
#define LH_REG_PM_SR_ENTRIES 0x2C4u
#define LH_REG_PM_PD_CYCLES 0x2C8u
#define LH_REG_PM_SR_CYCLES 0x2CCu
#define LH_REG_PM_OFF_QUEUE 0x2D0u
#define LH_REG_PM_OFF_SCHED 0x2D4u
#define LH_REG_PM_OFF_TRACKER 0x2D8u
#define LH_REG_PM_OFF_ECC 0x2DCu

/* field helpers */
#define LH_CTRL_ENABLE (1u << 0)
#define LH_APPLY_MAP (1u << 0)
#define LH_APPLY_TIMING (1u << 1)
#define LH_APPLY_TRACKER (1u << 2)
#define LH_LOCK_LOCK (1u << 0)

#define LH_STATUS_INIT_DONE0 (1u << 0)
#define LH_STATUS_INIT_DONE1 (1u << 1)
#define LH_STATUS_MAP_PENDING (1u << 2)
#define LH_STATUS_TIMING_PENDING (1u << 3)
#define LH_STATUS_MAP_REFUSED (1u << 4)
#define LH_STATUS_TIMING_REFUSED (1u << 5)
#define LH_STATUS_QUIESCENT (1u << 6)
#define LH_STATUS_READY (1u << 7)

#define LH_IRQ_ECC_CE (1u << 0)
#define LH_IRQ_ECC_UE (1u << 1)
#define LH_IRQ_PHY_ERR0 (1u << 2)
#define LH_IRQ_PHY_ERR1 (1u << 3)
#define LH_IRQ_APPLY_REFUSED (1u << 4)
#define LH_IRQ_RH_HEAVY (1u << 8)
#define LH_IRQ_RH_FAIL_CLOSED (1u << 9)
#define LH_IRQ_RH_PARITY (1u << 10)
#define LH_IRQ_THROTTLE (1u << 11)
#define LH_IRQ_ECC_EC (1u << 12)
#define LH_IRQ_MARK_AUTO (1u << 13)
#define LH_IRQ_LOG_OVERFLOW (1u << 14)
#define LH_IRQ_SCRUB_PASS (1u << 15)
#define LH_IRQ_ALL 0xFF1Fu

#define LH_MAP_CFG_ROW_BITS(v) ((v) & 0x1Fu)
#define LH_MAP_CFG_TWO_RANKS (1u << 8)
#define LH_MAP_CFG_COL_LOW_SHIFT 12
#define LH_MAP_CFG_COL_LOW_MASK (0x7u << LH_MAP_CFG_COL_LOW_SHIFT)
#define LH_MAP_CFG_COL_LOW(v) (((v) & 0x7u) << LH_MAP_CFG_COL_LOW_SHIFT)

#define LH_REF_CTRL_FGR (1u << 0)
#define LH_REF_CTRL_SB_EN (1u << 1)
#define LH_REF_CTRL_POSTPONE(v) (((v) & 0xFu) << 4)
#define LH_REF_CTRL_PULLIN(v) (((v) & 0xFu) << 8)
#define LH_LAT(rl, wl) (((rl) & 0x3Fu) | (((wl) & 0x3Fu) << 8))

#define LH_SCHED_WM(high, low) (((high) & 0x3Fu) | (((low) & 0x3Fu) << 8))
#define LH_PORT_CAP(rd, wr) (((rd) & 0x7Fu) | (((wr) & 0x3Fu) << 8))
#define LH_PAGE(policy, idle) (((policy) & 0x3u) | (((idle) & 0xFFFFu) << 16))
#define LH_THROTTLE(interval, force) (((interval) & 0xFFFFu) | (((force) & 0xFu) << 16))

#define LH_RH_CFG_RADIUS(v) ((v) & 0x3u)
#define LH_RH_THRESH(t, l) (((t) & 0x1FFFu) | (((l) & 0x1FFFu) << 16))
/* RH_THRESH reset, chosen for DDR5-5120 and a 32 ms window of 8,192 refreshes */
#define LH_RH_T_RESET 4096u
#define LH_RH_L_RESET 2048u
#define LH_RH_STATUS_FAIL_CLOSED (1u << 0)
#define LH_RH_STATUS_TRACKER_REFUSED (1u << 1)
#define LH_RH_STATUS_THROTTLED(v) (((v) >> 4) & 0xFu)
#define LH_RH_INJECT_CFG_PARITY (1u << 0)
#define LH_RH_INJECT_WORD_PARITY0 (1u << 1)
#define LH_RH_INJECT_WORD_PARITY1 (1u << 2)
/* mark of one rank, r = 0 or 1, in MARK0 or MARK1 */
#define LH_MARK(r, device) ((1u | (((device) & 0xFu) << 4)) << (8 * (r)))
#define LH_MARK_VALID(r) (1u << (8 * (r)))
#define LH_MARK_DEVICE_OF(value, r) (((value) >> (8 * (r) + 4)) & 0xFu)
#define LH_MARK_CFG_THRESHOLD(v) ((v) & 0xFFu)

#define LH_LOG_STATUS_OVERFLOW (1u << 0)
#define LH_LOG_TYPE_OF(info) ((info) & 0x3u)
#define LH_LOG_SOURCE_OF(info) (((info) >> 2) & 0x3u)
#define LH_LOG_SUB_OF(info) (((info) >> 4) & 0x1u)
#define LH_LOG_RANK_OF(info) (((info) >> 5) & 0x1u)
#define LH_LOG_DEVICE_OF(info) (((info) >> 8) & 0xFu)
#define LH_LOG_BG_OF(info) (((info) >> 12) & 0x7u)
#define LH_LOG_BANK_OF(info) (((info) >> 16) & 0x3u)
#define LH_LOG_COL_OF(info) (((info) >> 24) & 0x7Fu)
#define LH_LOG_TYPE_CE 1u
#define LH_LOG_TYPE_EC 2u
#define LH_LOG_TYPE_UE 3u
#define LH_LOG_SOURCE_DEMAND 0u
#define LH_LOG_SOURCE_MERGE 1u
#define LH_LOG_SOURCE_SCRUB 2u
#define LH_LOG_DEVICE_NONE 15u

#define LH_SCRUB_CTRL_ENABLE (1u << 0)
#define LH_SCRUB_INTERVAL(v) ((v) & 0xFFFFFFu)

#define LH_PM_CTRL_PD_EN (1u << 0)
#define LH_PM_CTRL_SR_EN (1u << 1)
#define LH_PM_PD_IDLE(v) ((v) & 0xFFFFu)
#define LH_PM_SR_IDLE(v) ((v) & 0xFFFFFFu)
/* state of rank r of subchannel s in PM_STATUS */
#define LH_PM_STATE_OF(value, s, r) (((value) >> (4 * (s) + 2 * (r))) & 0x3u)
#define LH_PM_STATE_ACTIVE 0u
#define LH_PM_STATE_PD 1u
#define LH_PM_STATE_SR 2u

#define LH_VERSION_VALUE 0x00010000u

#endif
