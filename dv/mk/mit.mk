# mitigation queues against the reference model in the testbench
MIT_SRC := dv/tb/tb_lh_mit.sv $(RTLDIR)/lh_mit.v
MIT_FLAGS := -CFLAGS -O1

$(eval $(call vtest,lh_mit_random,tb_lh_mit,$(MIT_SRC),+mode=random +seed=81,$(MIT_FLAGS)))

# mit_mode(name, plusargs): a mode that runs the binary of lh_mit_random
define mit_mode
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/lh_mit_random/Vtb_lh_mit
	@mkdir -p $(BUILD)/$(1)
	@BUILD=$(BUILD) scripts/run_test.sh $(1) $(BUILD)/lh_mit_random/Vtb_lh_mit +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),7) $(2)
endef

$(eval $(call mit_mode,lh_mit_edge,+mode=edge +seed=82))
$(eval $(call mit_mode,lh_mit_widen,+mode=widen +seed=83))
$(eval $(call mit_mode,lh_mit_full,+mode=full +seed=84))
$(eval $(call mit_mode,lh_mit_order,+mode=order +seed=85))
