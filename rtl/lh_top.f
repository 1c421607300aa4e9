rtl/lh_axi.v
rtl/lh_axi_ar.v
rtl/lh_axi_fifo.v
rtl/lh_axi_map.v
rtl/lh_axi_r.v
rtl/lh_axi_rob.v
rtl/lh_axi_wq.v
rtl/lh_axi_wr.v
rtl/lh_bank.v
rtl/lh_bank_timer.v
rtl/lh_clock_gate.v
rtl/lh_csr.v
rtl/lh_csr_pm.v
rtl/lh_csr_rh.v
rtl/lh_csr_ras.v
rtl/lh_ecc.v
rtl/lh_ecc_addr.v
rtl/lh_ecc_dec.v
rtl/lh_ecc_enc.v
rtl/lh_map.v
rtl/lh_map_check.v
rtl/lh_mit.v
rtl/lh_phy.v
rtl/lh_pm.v
rtl/lh_ram_1r1w.v
rtl/lh_ref.v
rtl/lh_rh.v
rtl/lh_rh_lfsr.v
rtl/lh_rh_update.v
rtl/lh_sched.v
rtl/lh_sched_age.v
rtl/lh_sched_arb.v
rtl/lh_sched_col.v
rtl/lh_sched_ins.v
rtl/lh_sched_pick.v
rtl/lh_sched_row.v
rtl/lh_sched_rq.v
rtl/lh_sched_wq.v
rtl/lh_scrub.v
rtl/lh_subch.v
rtl/lh_sync.v
rtl/lh_top.v
