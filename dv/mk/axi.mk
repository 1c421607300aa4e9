# port unit tests, one lh_axi with PORT 2 against the back end and map models in the testbench
AXI_RTL := $(sort $(wildcard $(RTLDIR)/lh_axi*.v)) $(RTLDIR)/lh_ram_1r1w.v $(RTLDIR)/lh_clock_gate.v
AXI_SRC := dv/tb/tb_lh_axi.sv $(wildcard dv/chk/lh_axi_chk.sv dv/chk/lh_axi_bind.sv dv/chk/lh_axi_cover.sv) $(AXI_RTL)

$(eval $(call vtest,lh_axi_bursts,tb_lh_axi,$(AXI_SRC),+test=bursts +seed=11))

# axi_mode(name, plusargs): a test that runs the binary of lh_axi_bursts
axi_mode = $(call vtest_shared,$(1),lh_axi_bursts,tb_lh_axi,$(2))

$(eval $(call axi_mode,lh_axi_order,+test=order +seed=12))
$(eval $(call axi_mode,lh_axi_rob_full,+test=rob_full +seed=13))
$(eval $(call axi_mode,lh_axi_wdb_full,+test=wdb_full +seed=14))
$(eval $(call axi_mode,lh_axi_backpressure,+test=backpressure +seed=15))
$(eval $(call axi_mode,lh_axi_reset,+test=reset +seed=16))
$(eval $(call axi_mode,lh_axi_rob_deadlock,+test=rob_deadlock +seed=17))
$(eval $(call axi_mode,lh_axi_throughput,+test=throughput +seed=18))
$(eval $(call axi_mode,lh_axi_errors,+test=errors +seed=19))
$(eval $(call vtest,lh_axi_reduced,tb_lh_axi,$(AXI_SRC),+test=random +seed=20,+define+LH_REDUCED))
$(eval $(call axi_mode,lh_axi_rules,+test=rules +seed=21))
$(eval $(call axi_mode,lh_axi_rd_free,+test=rd_free +seed=22))
$(eval $(call axi_mode,lh_axi_wdb_stall,+test=wdb_stall +seed=23))
$(eval $(call axi_mode,lh_axi_rob_sub,+test=rob_sub +seed=24))
