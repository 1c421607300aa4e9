# mitigation queues against the reference model in the testbench
MIT_SRC := dv/tb/tb_lh_mit.sv $(RTLDIR)/lh_mit.v
MIT_FLAGS := -CFLAGS -O1

$(eval $(call vtest,lh_mit_random,tb_lh_mit,$(MIT_SRC),+mode=random +seed=81,$(MIT_FLAGS)))

# mit_mode(name, plusargs): a mode that runs the binary of lh_mit_random
mit_mode = $(call vtest_shared,$(1),lh_mit_random,tb_lh_mit,$(2))

$(eval $(call mit_mode,lh_mit_edge,+mode=edge +seed=82))
$(eval $(call mit_mode,lh_mit_widen,+mode=widen +seed=83))
$(eval $(call mit_mode,lh_mit_full,+mode=full +seed=84))
$(eval $(call mit_mode,lh_mit_order,+mode=order +seed=85))
