# subchannel back end against the device model, one build shared by every mode
SUBCH_RTL = $(RTLDIR)/lh_subch.v $(wildcard $(RTLDIR)/lh_sched*.v) $(wildcard $(RTLDIR)/lh_bank*.v) \
	$(RTLDIR)/lh_ref.v $(wildcard $(RTLDIR)/lh_rh*.v) $(RTLDIR)/lh_mit.v $(RTLDIR)/lh_phy.v $(wildcard $(RTLDIR)/lh_ecc*.v) \
	$(RTLDIR)/lh_scrub.v $(RTLDIR)/lh_ram_1r1w.v $(RTLDIR)/lh_clock_gate.v $(RTLDIR)/lh_sync.v $(RTLDIR)/lh_pm.v
SUBCH_CHK = $(wildcard dv/chk/lh_sched_chk.sv dv/chk/lh_bank_chk.sv dv/chk/lh_ref_chk.sv \
	dv/chk/lh_phy_chk.sv dv/chk/lh_ecc_chk.sv dv/chk/lh_mit_chk.sv dv/chk/lh_mit_env_chk.sv dv/chk/lh_bank_timer_chk.sv dv/chk/lh_rh_chk.sv dv/chk/lh_subch_chk.sv \
	dv/chk/lh_pm_chk.sv dv/chk/lh_gate_chk.sv dv/chk/lh_sched_pick_chk.sv dv/chk/lh_sched_starve_chk.sv \
	dv/chk/lh_subch_cover.sv)
SUBCH_SRC = dv/cmodel/lh_cmodel_mem.c dv/cmodel/lh_cmodel_ecc.c dv/tb/lh_ddr5_pkg.sv dv/tb/lh_ddr5_model.sv \
	dv/tb/tb_lh_subch.sv $(SUBCH_CHK) $(SUBCH_RTL)

# SUBCH_CFLAGS adds compiler flags, -O0 for the mutant runs to shorten the C++ compile.
# SUBCH_GROUPS sets Verilator's output groups, 0 for the mutant runs so that every generated
# file is compiled alone and the object cache can reuse all but the mutated ones.
# The test build has a fixed number of groups with split functions, because at the default of
# one group per build job two cores compile the model in two units of several CPU minutes each.
SUBCH_CFLAGS ?=
SUBCH_GROUPS ?= 24
SUBCH_SPLIT = $(if $(filter 0,$(SUBCH_GROUPS)),,--output-split-cfuncs 1000)
$(eval $(call vtest,subch_random,tb_lh_subch,$(SUBCH_SRC),+mode=random +seed=31,$(if $(SUBCH_CFLAGS),-CFLAGS $(SUBCH_CFLAGS)) --output-groups $(SUBCH_GROUPS) $(SUBCH_SPLIT)))

# subch_mode(name, plusargs): a mode that runs the binary of subch_random
subch_mode = $(call vtest_shared,$(1),subch_random,tb_lh_subch,$(2))

$(eval $(call subch_mode,subch_caps,+mode=caps +seed=32))
$(eval $(call subch_mode,subch_closes,+mode=closes +seed=33))
$(eval $(call subch_mode,subch_ref_ab,+mode=ref_ab +seed=34))
$(eval $(call subch_mode,subch_ref_sb,+mode=ref_sb +seed=35))
$(eval $(call subch_mode,subch_seq_bw,+mode=seq_bw +seed=36))
$(eval $(call subch_mode,subch_rand_bw,+mode=rand_bw +seed=37))
$(eval $(call subch_mode,subch_wm_exit,+mode=wm_exit +seed=38))
$(eval $(call subch_mode,subch_pw_urgency,+mode=pw_urgency +seed=39))
$(eval $(call subch_mode,subch_single_writer,+mode=single_writer +seed=40))
$(eval $(call subch_mode,subch_urgency_pass,+mode=urgency_pass +seed=41))
$(eval $(call subch_mode,subch_ue,+mode=ue +seed=42))
$(eval $(call subch_mode,subch_phy_err,+mode=phy_err +seed=43))
$(eval $(call subch_mode,subch_act_rate,+mode=act_rate +seed=44))
$(eval $(call subch_mode,subch_scrub,+mode=scrub +seed=45))
$(eval $(call subch_mode,subch_ref_idle,+mode=ref_idle +seed=45))
$(eval $(call subch_mode,subch_bank_share,+mode=bank_share +seed=46))
$(eval $(call subch_mode,subch_mit_faw,+mode=mit_faw +seed=47))
$(eval $(call subch_mode,subch_ref_busy_rank,+mode=ref_busy_rank +seed=48))
$(eval $(call subch_mode,subch_mit_faw11,+mode=mit_faw_banks +banks=11 +seed=49))
$(eval $(call subch_mode,subch_mit_faw16,+mode=mit_faw_banks +banks=16 +seed=50))
$(eval $(call subch_mode,subch_age_order,+mode=age_order +seed=51))
$(eval $(call subch_mode,subch_closed_writes,+mode=closed_writes +seed=52))
$(eval $(call subch_mode,subch_wl_apply,+mode=wl_apply +seed=53))
$(eval $(call subch_mode,subch_rl_apply,+mode=rl_apply +seed=54))
$(eval $(call subch_mode,subch_rl_inflight,+mode=rl_inflight +seed=55))
$(eval $(call subch_mode,subch_ref_apply_mode,+mode=ref_apply_mode +seed=53))
$(eval $(call subch_mode,subch_ref_apply_balance,+mode=ref_apply_balance +seed=54))
$(eval $(call subch_mode,subch_ref_apply_keep,+mode=ref_apply_mode +keep +seed=56))
$(eval $(call subch_mode,subch_ref_apply_refi4,+mode=ref_apply_mode +refi4 +seed=57))
$(eval $(call subch_mode,subch_ref_apply_chain,+mode=ref_apply_mode +chain +seed=58))
$(eval $(call subch_mode,subch_temp_rate_skew,+mode=temp_rate_skew +seed=55))
# refresh at the legal edge of the interval rule, POSTPONE 1, under row misses with many writes
$(eval $(call subch_mode,subch_ref_edge_sb,+mode=ref_edge +seed=61))
$(eval $(call subch_mode,subch_ref_edge_sb2,+mode=ref_edge +seed=62))
$(eval $(call subch_mode,subch_ref_edge_sb3,+mode=ref_edge +seed=63))
$(eval $(call subch_mode,subch_ref_edge_ab,+mode=ref_edge +refab +seed=64))
$(eval $(call subch_mode,subch_ref_edge_ab2,+mode=ref_edge +refab +seed=65))
$(eval $(call subch_mode,subch_idle_close_run,+mode=idle_close_run +seed=53))
$(eval $(call subch_mode,subch_slow_timing,+mode=slow_timing +seed=54))
$(eval $(call subch_mode,subch_aged_pair,+mode=aged_pair +seed=55))
# bus turns longer than the rank run, so that the opener's kind waits while the other kind takes its row
$(eval $(call subch_mode,subch_aged_pair_turn,+mode=aged_pair +seed=56 +rank_run=8 +turnaround=24 +pairs=12 +limit=1000))
$(eval $(call subch_mode,subch_aged_pair_run1,+mode=aged_pair +seed=57 +rank_run=1 +turnaround=24 +pairs=1 +limit=2000))

# the subchannel testbench includes its mode files
$(BUILD)/subch_random/Vtb_lh_subch: $(wildcard dv/tb/tb_lh_subch_*.sv)
