# mitigation queues against the reference model in the testbench
MIT_SRC := dv/tb/tb_lh_mit.sv $(RTLDIR)/lh_mit.v
# The line points of the unrolled banks are registered in one function of about 24,000 lines,
# which gcc took 1,400 CPU seconds to compile at -O1. Split, and with the __Slow files left
# unoptimized as in the common flags, the build takes about 80 CPU seconds.
MIT_FLAGS := --output-split-cfuncs 1000

$(eval $(call vtest,lh_mit_random,tb_lh_mit,$(MIT_SRC),+mode=random +seed=81,$(MIT_FLAGS)))

# mit_mode(name, plusargs): a mode that runs the binary of lh_mit_random
mit_mode = $(call vtest_shared,$(1),lh_mit_random,tb_lh_mit,$(2))

$(eval $(call mit_mode,lh_mit_edge,+mode=edge +seed=82))
$(eval $(call mit_mode,lh_mit_widen,+mode=widen +seed=83))
$(eval $(call mit_mode,lh_mit_full,+mode=full +seed=84))
$(eval $(call mit_mode,lh_mit_order,+mode=order +seed=85))
