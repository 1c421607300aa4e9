# elaboration check: no latch, no combinational loop, no undriven or multiply driven net
set files [split [string trim [read [open rtl/lh_top.f]]] "\n"]
set defs ""
if {[info exists ::env(LH_REDUCED)]} { set defs "-DLH_REDUCED" }
yosys "read_slang -Irtl $defs --top lh_top [join $files " "]"
yosys "hierarchy -check -top lh_top"
yosys "proc"
yosys "flatten"
yosys "opt_clean"
yosys "select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
yosys "check -assert -noinit"
