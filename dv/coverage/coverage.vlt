`verilator_config

// testbench, checkers and models carry no line or branch points, their cover properties stay
coverage_off -file "*dv/*"
