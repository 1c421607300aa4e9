# ecc reference model against galois vectors, and lh_ecc against the model
ECC_MODEL := dv/cmodel/lh_cmodel_ecc.c
ECC_RTL := $(RTLDIR)/lh_ecc.v $(RTLDIR)/lh_ecc_enc.v $(RTLDIR)/lh_ecc_dec.v $(RTLDIR)/lh_ecc_addr.v \
	$(RTLDIR)/lh_ram_1r1w.v $(RTLDIR)/lh_clock_gate.v
ECC_CHK := $(wildcard dv/chk/lh_ecc_chk.sv dv/chk/lh_ecc_bind.sv)
ECC_FLAGS := -CFLAGS -O0

$(eval $(call vtest,ecc_vectors,tb_ecc_vectors,dv/tb/tb_ecc_vectors.sv $(ECC_MODEL),,$(ECC_FLAGS)))
$(eval $(call vtest,lh_ecc,tb_lh_ecc,dv/tb/tb_lh_ecc.sv $(ECC_CHK) $(ECC_RTL) $(ECC_MODEL),,$(ECC_FLAGS)))

$(eval $(call vtest_shared,lh_ecc_mark_change,lh_ecc,tb_lh_ecc,+mark_change))

# marks, counters and error log model against hand-worked cases
RAS_MODEL := dv/cmodel/lh_cmodel_ras.c dv/cmodel/lh_cmodel_mem.c dv/cmodel/lh_cmodel_ecc.c
TESTS += lh_ras_model
$(BUILD)/lh_ras_model/lh_ras_model_test: dv/cmodel/lh_ras_model_test.c $(RAS_MODEL) dv/cmodel/lh_cmodel_ras.h \
		dv/cmodel/lh_cmodel_ecc.c sw/lh_regs.h
	@mkdir -p $(BUILD)/lh_ras_model
	@$(CC) -O1 -Wall -Wextra -Isw -Idv/cmodel -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd \
		-o $@ dv/cmodel/lh_ras_model_test.c $(RAS_MODEL)
.PHONY: test-lh_ras_model
test-lh_ras_model: $(BUILD)/lh_ras_model/lh_ras_model_test
	@BUILD=$(BUILD) scripts/run_test.sh lh_ras_model $<

# patrol scrub alone with a fast responder, a whole pass at the smallest map in the reduced build
SCRUB_SRC := dv/tb/tb_lh_scrub.sv $(wildcard dv/chk/lh_scrub_chk.sv) $(RTLDIR)/lh_scrub.v

$(eval $(call vtest,lh_scrub,tb_lh_scrub,$(SCRUB_SRC),+pass,+define+LH_REDUCED -CFLAGS -O2))
$(eval $(call vtest,lh_scrub_full,tb_lh_scrub,$(SCRUB_SRC),,))
