`verilator_config
// the clock gate holds its enable in a latch on purpose, which is the standard glitch-free gate
lint_off -rule LATCH -file "*lh_clock_gate.v"
// the scan enable reaches the clock gates of the power manager, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*lh_top.v" -match "*cg_test_en*"
