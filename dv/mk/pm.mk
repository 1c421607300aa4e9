# power manager and its registers against the reference model in the testbench
PM_RTL := $(RTLDIR)/lh_pm.v $(RTLDIR)/lh_csr_pm.v
PM_SRC := dv/tb/tb_lh_pm.sv dv/chk/lh_pm_chk.sv $(PM_RTL)
PM_FLAGS := -CFLAGS -O0

$(eval $(call vtest,lh_pm_random,tb_lh_pm,$(PM_SRC),+mode=random +seed=71,$(PM_FLAGS)))

# pm_mode(name, plusargs): a mode that runs the binary of lh_pm_random
pm_mode = $(call vtest_shared,$(1),lh_pm_random,tb_lh_pm,$(2))

$(eval $(call pm_mode,lh_pm_entry,+mode=entry +seed=72))
$(eval $(call pm_mode,lh_pm_self_refresh,+mode=self_refresh +seed=73))
$(eval $(call pm_mode,lh_pm_timing,+mode=timing +seed=74))
$(eval $(call pm_mode,lh_pm_reset,+mode=reset +seed=75))
$(eval $(call pm_mode,lh_pm_saturate,+mode=saturate +seed=77))
$(eval $(call vtest,lh_pm_reduced,tb_lh_pm,$(PM_SRC),+mode=random +seed=76,$(PM_FLAGS) +define+LH_REDUCED))
