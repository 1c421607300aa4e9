# RAM wrapper's ASAP7 tile build on the fakeregfile models
RAM_SRC := dv/models/fakeregfile_32x46.v dv/models/fakeregfile_64x64.v dv/models/fakeregfile_128x64.v \
	dv/tb/tb_lh_ram_case.sv dv/tb/tb_lh_ram_tiles.sv $(RTLDIR)/lh_ram_1r1w.v

$(eval $(call vtest,ram_tiles,tb_lh_ram_tiles,$(RAM_SRC),,+define+LH_ASAP7_RAM -CFLAGS -O0))
