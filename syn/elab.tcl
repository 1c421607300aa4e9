# elaboration check: no latch but the clock gate's, no combinational loop, no undriven or multiply driven net
set files [split [string trim [read [open rtl/lh_top.f]]] "\n"]
set defs ""
if {[info exists ::env(LH_REDUCED)]} { set defs "-DLH_REDUCED" }
yosys "read_slang -Irtl $defs --top lh_top [join $files " "]"
yosys "hierarchy -check -top lh_top"
yosys "proc"

# the one latch allowed is the enable latch of lh_clock_gate (the cell driving enable_latch),
# which holds the enable while the clock is low so that the gated clock cannot glitch
yosys "select -assert-count 1 lh_clock_gate/t:\$dlatch"
yosys "select -assert-count 1 lh_clock_gate/w:enable_latch %ci1 lh_clock_gate/t:\$dlatch %i"
yosys "select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u lh_clock_gate/w:enable_latch %ci1 %d"

yosys "flatten"
yosys "opt_clean"
yosys "check -assert -noinit"
