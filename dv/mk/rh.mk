# tracker reference model against hand-worked cases, and lh_rh against the model
RH_MODEL := dv/cmodel/lh_cmodel_rh.c
RH_RTL := $(wildcard $(RTLDIR)/lh_rh*.v) $(RTLDIR)/lh_ram_1r1w.v
RH_CHK := $(wildcard dv/chk/lh_rh_chk.sv dv/chk/lh_rh_bind.sv)
RH_SRC := dv/tb/tb_lh_rh.sv $(RH_CHK) $(RH_RTL) $(RH_MODEL)
RH_FLAGS := -CFLAGS -O0

TESTS += lh_rh_model
$(BUILD)/lh_rh_model/lh_rh_model_test: dv/cmodel/lh_rh_model_test.c $(RH_MODEL) dv/cmodel/lh_cmodel_rh.h
	@mkdir -p $(BUILD)/lh_rh_model
	@$(CC) -O1 -Wall -Wextra -Idv/cmodel -o $@ dv/cmodel/lh_rh_model_test.c $(RH_MODEL)
.PHONY: test-lh_rh_model
test-lh_rh_model: $(BUILD)/lh_rh_model/lh_rh_model_test
	@BUILD=$(BUILD) scripts/run_test.sh lh_rh_model $<

# the reset T and L against benign ACT streams over two full windows of the test configuration
TESTS += lh_rh_benign
$(BUILD)/lh_rh_benign/lh_rh_benign_test: dv/cmodel/lh_rh_benign_test.c $(RH_MODEL) $(MAP_MODEL) \
		dv/cmodel/lh_cmodel_rh.h dv/cmodel/lh_cmodel_map.h sw/lh_regs.h
	@mkdir -p $(BUILD)/lh_rh_benign
	@$(CC) -O2 -Wall -Wextra -Isw -Idv/cmodel -o $@ dv/cmodel/lh_rh_benign_test.c $(RH_MODEL) $(MAP_MODEL) -lm
.PHONY: test-lh_rh_benign
test-lh_rh_benign: $(BUILD)/lh_rh_benign/lh_rh_benign_test
	@BUILD=$(BUILD) scripts/run_test.sh lh_rh_benign $<

$(eval $(call vtest,lh_rh_random,tb_lh_rh,$(RH_SRC),+mode=random +seed=51,$(RH_FLAGS)))

# rh_mode(name, plusargs): a mode that runs the binary of lh_rh_random
rh_mode = $(call vtest_shared,$(1),lh_rh_random,tb_lh_rh,$(2))

$(eval $(call rh_mode,lh_rh_b2b,+mode=b2b +seed=52))
$(eval $(call rh_mode,lh_rh_hot,+mode=hot +seed=53))
$(eval $(call rh_mode,lh_rh_spill,+mode=spill +seed=54))
$(eval $(call rh_mode,lh_rh_window,+mode=window +seed=55))
$(eval $(call rh_mode,lh_rh_clear,+mode=clear +seed=56))
$(eval $(call rh_mode,lh_rh_cfg,+mode=cfg +seed=57))
$(eval $(call rh_mode,lh_rh_parity,+mode=parity +seed=58))
$(eval $(call rh_mode,lh_rh_reset,+mode=reset +seed=59))
$(eval $(call vtest,lh_rh_reduced,tb_lh_rh,$(RH_SRC),+mode=random +seed=60,$(RH_FLAGS) +define+LH_REDUCED))

# a recording of the top_rh_benign_acts_* modes replayed again, outside CI:
# make benign-replay ACTS=build/top_rh_benign_acts_seq/acts.txt MOVE_ON=0
$(BUILD)/benign_replay/lh_rh_replay: dv/cmodel/lh_rh_replay_main.c dv/cmodel/lh_rh_replay.c $(RH_MODEL) \
		dv/cmodel/lh_rh_replay.h dv/cmodel/lh_cmodel_rh.h sw/lh_regs.h
	@mkdir -p $(BUILD)/benign_replay
	@$(CC) -O2 -Wall -Wextra -Isw -Idv/cmodel -o $@ dv/cmodel/lh_rh_replay_main.c dv/cmodel/lh_rh_replay.c $(RH_MODEL)
.PHONY: benign-replay
benign-replay: $(BUILD)/benign_replay/lh_rh_replay
	$< $(ACTS) $(or $(MOVE_ON),1)
