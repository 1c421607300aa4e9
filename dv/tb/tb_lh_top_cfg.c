#include "lh_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* exported by the testbench: queues one apb write */
extern void apb_write(int addr, int data);

void tb_lh_top_configure(int fgr, int sb_en, int refi, int refi2, int enable)
{
    apb_write(LH_REG_IRQ_MASK, 0);
    apb_write(LH_REG_REF_CTRL, (fgr ? LH_REF_CTRL_FGR : 0) | (sb_en ? LH_REF_CTRL_SB_EN : 0) |
                                   LH_REF_CTRL_POSTPONE(4) | LH_REF_CTRL_PULLIN(4));
    apb_write(LH_REG_T_REFI, refi);
    apb_write(LH_REG_T_REFI2, refi2);
    apb_write(LH_REG_LAT, LH_LAT(10, 8));
    apb_write(LH_REG_APPLY, LH_APPLY_TIMING);
    if (enable)
        apb_write(LH_REG_CTRL, LH_CTRL_ENABLE);
}

void tb_lh_top_enable(void)
{
    apb_write(LH_REG_CTRL, LH_CTRL_ENABLE);
}

#ifdef __cplusplus
}
#endif
