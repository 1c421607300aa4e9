# device model self-test and top-level tests
DDR5_MODEL_SRC := dv/cmodel/lh_cmodel_mem.c dv/cmodel/lh_cmodel_ecc.c dv/tb/lh_ddr5_pkg.sv dv/tb/lh_ddr5_model.sv

$(eval $(call vtest,ddr5_model,tb_lh_ddr5,$(DDR5_MODEL_SRC) dv/tb/tb_lh_ddr5.sv,))

# top level: one build per configuration, shared by the modes
TOP_RTL = $(filter-out $(RTLDIR)/lh_top_%,$(wildcard $(RTLDIR)/lh_*.v))
TOP_SRC = dv/cmodel/lh_cmodel_mem.c dv/cmodel/lh_cmodel_ecc.c dv/cmodel/lh_cmodel_map.c dv/cmodel/lh_cmodel_ras.c \
	dv/cmodel/lh_cmodel_rh.c dv/cmodel/lh_rh_replay.c dv/tb/tb_lh_top_cfg.c dv/tb/tb_lh_top_rh.c \
	dv/tb/lh_ddr5_pkg.sv dv/tb/lh_ddr5_model.sv dv/tb/tb_lh_top_axi_if.sv dv/tb/tb_lh_top_pkg.sv \
	dv/tb/tb_lh_top.sv $(wildcard dv/chk/*.sv) $(TOP_RTL)

# more, smaller compile units: at the default of one group per job a unit of the top level
# needs about 10 GB in the compiler
TOP_VFLAGS := --output-groups 24 --output-split-cfuncs 1000 -Idv/tb

$(eval $(call vtest,top_smoke,tb_lh_top,$(TOP_SRC),+mode=smoke,$(TOP_VFLAGS)))

# Coverage counters make a top-level run about twice as slow. The longest tracker runs reach no
# line, branch or cover point that the other tests miss, so they run top_plain, the same build
# without coverage, and make coverage expects no data of them. A run that becomes the only one
# to reach a point must leave this list, or the coverage figures drop.
TOP_PLAIN := $(addprefix top_,rh_benign_acts_seqbw rh_benign rh_map_apply rh_benign_acts_random rh_benign_acts_seq \
	rh_benign_acts_zipf rh_meter rh_attack_bw_seq_rid rh_attack_bw_rid rh_benign_bw rh_escape rh_benign_bw_seq \
	rh_benign_bw_write rh_attack_bw_write rh_attack_bw rh_attack_bw_seq)
$(eval $(call vbuild,top_plain,tb_lh_top,$(TOP_SRC),$(TOP_VFLAGS),$(VFLAGS_PLAIN)))
top_binary = $(if $(filter $(1),$(TOP_PLAIN)),top_plain,top_smoke)
TOP_BINARIES := $(BUILD)/top_smoke/Vtb_lh_top $(BUILD)/top_plain/Vtb_lh_top $(BUILD)/top_reduced/Vtb_lh_top

# the mode families are included into the testbench module
$(TOP_BINARIES): dv/tb/tb_lh_top_traffic.sv dv/tb/tb_lh_top_rh.sv dv/tb/tb_lh_top_rh_modes.sv \
	dv/tb/tb_lh_top_wait.sv dv/tb/tb_lh_top_ecc.sv dv/tb/tb_lh_top_pm.sv dv/cmodel/lh_cmodel_rh.h dv/cmodel/lh_cmodel_ras.h

# idle clock gating against the target of 95% gated cycles per group
$(TOP_BINARIES): dv/tb/tb_lh_top_idle.sv

# the benign port beside an attack at T 256, L 4 and REFS 4, with read lines to the attacked bank
# timed apart from the others
$(TOP_BINARIES): dv/tb/tb_lh_top_attack.sv

# benign generators at the reset tracker configuration, their ACTs replayed in the tracker model
$(TOP_BINARIES): dv/tb/tb_lh_top_benign.sv dv/cmodel/lh_rh_replay.h

# R and W beats per cycle of one port, both builds
$(TOP_BINARIES): dv/tb/tb_lh_top_rate.sv

# scheduler progress, latency and refresh applies, temp_rate skew
$(TOP_BINARIES): dv/tb/tb_lh_top_apply.sv

TOP_APPLY_MODES := livelock_idle livelock_timing wl_apply ref_apply_mode temp_rate_skew

# same-bank sets across timing applies: the shortest same-bank T_REFI2 that an apply takes, applies
# one set apart, and applies out of same-bank refresh, all behind a REFSB
$(TOP_BINARIES): dv/tb/tb_lh_top_refset.sv
TOP_APPLY_MODES += ref_set_short ref_set_reset ref_set_leave

# intervals one below the apply rule, refused, and at it, idle and under traffic
$(TOP_BINARIES): dv/tb/tb_lh_top_refbound.sv
TOP_APPLY_MODES += ref_bound_ab ref_bound_sb

# same-bank sets at their bound with the shortest interval beside mitigation of every sampled ACT
$(TOP_BINARIES): dv/tb/tb_lh_top_sbmit.sv
TOP_APPLY_MODES += sbmit

$(foreach m,$(TOP_APPLY_MODES),$(eval $(call vtest_shared,top_$(m),$(call top_binary,top_$(m)),tb_lh_top,+mode=$(m))))

# the balance carried across applies under traffic, reduced build only
$(foreach m,$(TOP_APPLY_MODES) ref_apply_balance,$(eval $(call vtest_shared,top_reduced_$(m),top_reduced,tb_lh_top,+mode=$(m))))

# ordering case c (scrub write-back against a port write) is the chipkill mode ecc_scrub_race
TOP_MODES := random decerr ue reset phy_err scrub seq_bw rand_bw refresh qos_starve same_id_line \
	partial_urgent single_writer merge_chain merge_ue one_port_rate

# the first write of a pair to one line inserted while the scheduler clock is gated
TOP_MODES += gated_insert

$(foreach m,$(TOP_MODES),$(eval $(call vtest_shared,top_$(m),$(call top_binary,top_$(m)),tb_lh_top,+mode=$(m))))

# tracker and mitigation, full build only
TOP_RH_MODES := rh_single rh_double rh_many rh_rotate rh_heavy_exit rh_back_to_back rh_thresholds \
	rh_refresh_bound rh_radius2 rh_benign rh_benign_bw rh_benign_bw_seq rh_escape rh_fail_closed rh_cfg_parity \
	rh_word_parity rh_meter rh_telemetry

# T_RC 3, the shortest ACT spacing of one bank that the short timing allows, and map applies after traffic
TOP_RH_MODES += rh_back_to_back_trc3 rh_map_apply

# The long tracker runs take 650 to 900 CPU seconds on a loaded machine, close to the default
# limit, because a busy machine slows each core, so they get twice that.
RUN_LIMIT_top_rh_benign := 1800
RUN_LIMIT_top_rh_benign_bw := 1800
RUN_LIMIT_top_rh_benign_bw_write := 1800
RUN_LIMIT_top_rh_map_apply := 1800

$(foreach m,$(TOP_RH_MODES),$(eval $(call vtest_shared,top_$(m),$(call top_binary,top_$(m)),tb_lh_top,+mode=$(m))))

# the benign random-read port beside a write attack on one bank, at the short-window settings of
# the attack runs, with a metered span as in rh_benign_bw_seq
$(eval $(call vtest_shared,top_rh_benign_bw_write,$(call top_binary,top_rh_benign_bw_write),tb_lh_top,+mode=rh_attack_bw_write \
	+attack_name=rh_benign_bw_write +span_metered +benign_depth=64))

# the benign port beside an attack at T 256, L 4 and REFS 4, on the seed with the largest loss seen
TOP_ATTACK_MODES := rh_attack_bw rh_attack_bw_seq rh_attack_bw_write
ATTACK_SEED_rh_attack_bw := 6
ATTACK_SEED_rh_attack_bw_seq := 1
ATTACK_SEED_rh_attack_bw_write := 7
$(foreach m,$(TOP_ATTACK_MODES),$(eval RUN_LIMIT_top_$(m) := 1800))
$(foreach m,$(TOP_ATTACK_MODES),$(eval $(call vtest_shared,top_$(m),$(call top_binary,top_$(m)),tb_lh_top,+mode=$(m) +seed=$(ATTACK_SEED_$(m)))))

# the random-line and 16-line burst attacks on a sub-bank drawn from the seed, with the benign
# port's ARIDs drawn at random from 0 to 7, every attacker read on ARID 0 and a metered third span
ATTACK_RID_ARGS := +span_metered +benign_ids=8 +benign_id_random +attack_random_bank +attack_id=0
ATTACK_SEED_rh_attack_bw_rid := 4
ATTACK_SEED_rh_attack_bw_seq_rid := 2
RUN_LIMIT_top_rh_attack_bw_rid := 1800
RUN_LIMIT_top_rh_attack_bw_seq_rid := 1800
$(eval $(call vtest_shared,top_rh_attack_bw_rid,$(call top_binary,top_rh_attack_bw_rid),tb_lh_top,+mode=rh_attack_bw +attack_name=rh_attack_bw_rid \
	+seed=$(ATTACK_SEED_rh_attack_bw_rid) $(ATTACK_RID_ARGS)))
$(eval $(call vtest_shared,top_rh_attack_bw_seq_rid,$(call top_binary,top_rh_attack_bw_seq_rid),tb_lh_top,+mode=rh_attack_bw_seq \
	+attack_name=rh_attack_bw_seq_rid +seed=$(ATTACK_SEED_rh_attack_bw_seq_rid) $(ATTACK_RID_ARGS)))

# The same attack with a new random column for every attacker read, port 0 running on from the
# unattacked span into the attacked one, and each benign burst from its own random 16 MiB
# boundary. The metered runs apply metering with the tracker group, before the idle windows.
# Each target runs on the seed with the lowest figure seen.
ATTACK_REPRO_ARGS := +benign_ids=8 +benign_id_random +attack_random_bank +attack_id=0 +attack_column_random \
	+benign_continuous +alone_clean
ATTACK_REPRO_MODE_rand := rh_attack_bw
ATTACK_REPRO_MODE_burst := rh_attack_bw_seq +burst_random_start
ATTACK_REPRO_METER_plain :=
ATTACK_REPRO_METER_metered := +metered
ATTACK_SEED_rh_attack_bw_rand_plain := 6
ATTACK_SEED_rh_attack_bw_rand_metered := 6
ATTACK_SEED_rh_attack_bw_burst_plain := 2
ATTACK_SEED_rh_attack_bw_burst_metered := 8
$(foreach c,rand burst,$(foreach m,plain metered,$(eval $(call vtest_shared,top_rh_attack_bw_$(c)_$(m),top_smoke,tb_lh_top,\
	+mode=$(ATTACK_REPRO_MODE_$(c)) +attack_name=rh_attack_bw_$(c)_$(m) +seed=$(ATTACK_SEED_rh_attack_bw_$(c)_$(m)) \
	$(ATTACK_REPRO_METER_$(m)) $(ATTACK_REPRO_ARGS)))))

# seed 3 of the metered random-line input, where RH_THROTTLES ends one above the tracker model
$(eval $(call vtest_shared,top_rh_attack_bw_throttles,top_smoke,tb_lh_top,+mode=rh_attack_bw \
	+attack_name=rh_attack_bw_throttles +seed=3 +metered $(ATTACK_REPRO_ARGS)))

# chipkill, both builds
TOP_ECC_MODES := ecc_fail_stuck ecc_fail_random ecc_fail_bits ecc_mark_register ecc_mark_traffic ecc_mark_auto \
	ecc_erasure_plus ecc_counters ecc_log ecc_scrub_repair ecc_scrub_race ecc_scrub_drop ecc_scrub_reset

$(foreach m,$(TOP_ECC_MODES),$(eval $(call vtest_shared,top_$(m),$(call top_binary,top_$(m)),tb_lh_top,+mode=$(m))))

# power states, both builds
TOP_PM_MODES := pm_pd_traffic pm_sr_traffic pm_refresh pm_tracker pm_attack pm_reset pm_counters pm_idle_regs

$(foreach m,$(TOP_PM_MODES),$(eval $(call vtest_shared,top_$(m),$(call top_binary,top_$(m)),tb_lh_top,+mode=$(m))))

# reduced build: top_reduced runs the random mode, the other modes share its binary
# reduced rand_bw prints its figure only: 8 banks at T_RC 16 cap random row misses at half of peak
$(eval $(call vtest,top_reduced,tb_lh_top,$(TOP_SRC),+mode=random,+define+LH_REDUCED $(TOP_VFLAGS)))

$(foreach m,$(filter-out random,$(TOP_MODES)) $(TOP_ECC_MODES) $(TOP_PM_MODES),\
	$(eval $(call vtest_shared,top_reduced_$(m),top_reduced,tb_lh_top,+mode=$(m))))

# idle period after traffic, full build only
$(eval $(call vtest_shared,top_pm_idle,$(call top_binary,top_pm_idle),tb_lh_top,+mode=pm_idle))

# benign ACTs recorded at the PHY, full build only
# The replay scales the recording to the window, so the triad, uniform random and Zipf spans
# need only hold the generators at their steady rate. The seq_bw regions take about 560,000
# cycles for one pass at 93% of peak, and their rows are replayed unmoved, so the seqbw span
# must hold a whole pass or the rows of the part it holds would be counted too often.
BENIGN_SPAN_seq := 160000
BENIGN_SPAN_random := 160000
BENIGN_SPAN_zipf := 160000
BENIGN_SPAN_seqbw := 640000
$(foreach k,seq random zipf,$(eval RUN_LIMIT_top_rh_benign_acts_$(k) := 1800))
RUN_LIMIT_top_rh_benign_acts_seqbw := 3600
$(foreach k,seq random zipf seqbw,$(eval $(call vtest_shared,top_rh_benign_acts_$(k),$(call top_binary,top_rh_benign_acts_$(k)),tb_lh_top,\
	+mode=rh_benign_acts_$(k) +benign_span=$(BENIGN_SPAN_$(k)) +acts_file=$(BUILD)/top_rh_benign_acts_$(k)/acts.txt)))

# The top-level builds take longest, so make test starts them first, top_plain ahead because
# the longest run waits for it, and once they are built the modes that simulate longest, so
# that no long run is left alone at the end. The order follows the CPU times of make test.
TOP_LONGEST := rh_benign_acts_seqbw rh_benign rh_map_apply rh_benign_acts_seq rh_benign_acts_random \
	rh_benign_acts_zipf rh_meter rh_escape rh_benign_bw rh_benign_bw_seq rh_benign_bw_write pm_idle_regs pm_idle
TOP_FIRST := $(TOP_PLAIN) top_smoke top_reduced $(addprefix top_,$(TOP_LONGEST) $(TOP_RH_MODES) $(TOP_ATTACK_MODES)) \
	top_rh_attack_bw_rid top_rh_attack_bw_seq_rid \
	top_pm_attack top_reduced_pm_attack
first_of_each = $(if $(1),$(firstword $(1)) $(call first_of_each,$(filter-out $(firstword $(1)),$(1))))
TESTS := $(call first_of_each,$(foreach test,$(TOP_FIRST),$(filter $(test),$(TESTS)))) $(filter-out $(TOP_FIRST),$(filter top_%,$(TESTS))) \
	$(filter-out top_%,$(TESTS))
