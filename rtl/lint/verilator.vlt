`verilator_config
// the clock gate holds its enable in a latch on purpose, which is the standard glitch-free gate
lint_off -rule LATCH -file "*lh_clock_gate.v"
