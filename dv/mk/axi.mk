# port unit tests, one lh_axi with PORT 2 against the back end and map models in the testbench
AXI_RTL := $(sort $(wildcard $(RTLDIR)/lh_axi*.v)) $(RTLDIR)/lh_ram_1r1w.v $(RTLDIR)/lh_clock_gate.v
AXI_SRC := dv/tb/tb_lh_axi.sv $(wildcard dv/chk/lh_axi_chk.sv dv/chk/lh_axi_bind.sv dv/chk/lh_axi_cover.sv) $(AXI_RTL)

$(eval $(call vtest,lh_axi_bursts,tb_lh_axi,$(AXI_SRC),+test=bursts +seed=11))
$(eval $(call vtest,lh_axi_order,tb_lh_axi,$(AXI_SRC),+test=order +seed=12))
$(eval $(call vtest,lh_axi_rob_full,tb_lh_axi,$(AXI_SRC),+test=rob_full +seed=13))
$(eval $(call vtest,lh_axi_wdb_full,tb_lh_axi,$(AXI_SRC),+test=wdb_full +seed=14))
$(eval $(call vtest,lh_axi_backpressure,tb_lh_axi,$(AXI_SRC),+test=backpressure +seed=15))
$(eval $(call vtest,lh_axi_reset,tb_lh_axi,$(AXI_SRC),+test=reset +seed=16))
$(eval $(call vtest,lh_axi_rob_deadlock,tb_lh_axi,$(AXI_SRC),+test=rob_deadlock +seed=17))
$(eval $(call vtest,lh_axi_throughput,tb_lh_axi,$(AXI_SRC),+test=throughput +seed=18))
$(eval $(call vtest,lh_axi_errors,tb_lh_axi,$(AXI_SRC),+test=errors +seed=19))
$(eval $(call vtest,lh_axi_reduced,tb_lh_axi,$(AXI_SRC),+test=random +seed=20,+define+LH_REDUCED))
$(eval $(call vtest,lh_axi_rules,tb_lh_axi,$(AXI_SRC),+test=rules +seed=21))
$(eval $(call vtest,lh_axi_rd_free,tb_lh_axi,$(AXI_SRC),+test=rd_free +seed=22))
$(eval $(call vtest,lh_axi_wdb_stall,tb_lh_axi,$(AXI_SRC),+test=wdb_stall +seed=23))
$(eval $(call vtest,lh_axi_rob_sub,tb_lh_axi,$(AXI_SRC),+test=rob_sub +seed=24))
