# address map and register block tests
MAP_MODEL := dv/cmodel/lh_cmodel_map.c
MAP_RTL := $(RTLDIR)/lh_map.v $(RTLDIR)/lh_map_check.v
MAP_CHK := $(wildcard dv/chk/lh_map_chk.sv dv/chk/lh_map_bind.sv)
CSR_RTL := $(RTLDIR)/lh_csr.v $(RTLDIR)/lh_csr_rh.v $(RTLDIR)/lh_csr_ras.v $(RTLDIR)/lh_csr_pm.v
CSR_CHK := $(wildcard dv/chk/lh_csr_chk.sv dv/chk/lh_csr_ras_chk.sv dv/chk/lh_csr_bind.sv dv/chk/lh_csr_cover.sv)

# the testbenches are long straight-line code that runs for a few thousand
# cycles, so they build without c++ optimization to keep the build short
FRONTEND_FLAGS := -CFLAGS -O0

$(eval $(call vtest,lh_map_full,tb_lh_map,dv/tb/tb_lh_map.sv $(MAP_CHK) $(MAP_RTL) $(MAP_MODEL),,$(FRONTEND_FLAGS)))
$(eval $(call vtest,lh_map_reduced,tb_lh_map,dv/tb/tb_lh_map.sv $(MAP_CHK) $(MAP_RTL) $(MAP_MODEL),,$(FRONTEND_FLAGS) +define+LH_REDUCED))

CSR_SOURCES := dv/tb/tb_lh_csr.sv $(CSR_CHK) $(CSR_RTL) dv/cmodel/lh_csr_test.c $(MAP_MODEL)
$(eval $(call vtest,lh_csr,tb_lh_csr,$(CSR_SOURCES),,$(FRONTEND_FLAGS)))
$(eval $(call vtest,lh_csr_reduced,tb_lh_csr,$(CSR_SOURCES),,$(FRONTEND_FLAGS) +define+LH_REDUCED))
