# elaboration check: no latch but the clock gate's, no combinational loop, no undriven or multiply driven net
set files [split [string trim [read [open rtl/lh_top.f]]] "\n"]
set defs ""
if {[info exists ::env(LH_REDUCED)]} { set defs "-DLH_REDUCED" }
yosys "read_slang -Irtl $defs --top lh_top [join $files " "]"
yosys "hierarchy -check -top lh_top"
yosys "proc"

yosys "flatten"
yosys "opt_clean"

# the enable latch of each lh_clock_gate (u_gate_* of lh_subch, found by the wire it drives) is
# the one latch allowed, because it holds the enable while the clock is low so that the gated
# clock cannot glitch. read_slang flattens the hierarchy, so the cells are matched by name. The check
# follows opt_clean, which removes the latches of loop variables that nothing reads.
set gate_latches [expr {[info exists ::env(LH_REDUCED)] ? 4 : 8}]
yosys "select -set gate_latch w:*.u_gate_queue.enable_latch* w:*.u_gate_sched.enable_latch* %u w:*.u_gate_tracker.enable_latch* %u w:*.u_gate_ecc.enable_latch* %u %ci1 t:\$dlatch %i"
yosys "select -assert-count $gate_latches @gate_latch"
yosys "select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u @gate_latch %d"
yosys "check -assert -noinit"
