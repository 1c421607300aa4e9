yosys -import

set top $::env(DESIGN_NAME)
set results $::env(LH_SHELL_RESULTS)

# port lists of the units from the blackboxes of the RTL read
read_rtlil $results/1_1_yosys_canonicalize.rtlil
delete A:blackbox %n
read_verilog $results/1_2_yosys.v
hierarchy -top $top

# every unit instance turns into the ports of the shell
set units {}
foreach unit $::env(LH_SHELL_UNITS) {
  lappend units $top/t:$unit
}
if { [llength [tee -q -s result.string select -list {*}$units]] == 0 } {
  error "no unit instance in $top"
}
expose -evert -sep _ {*}$units
if { [llength [tee -q -s result.string select -list {*}$units]] != 0 } {
  error "unit instances left in $top"
}

# generate scopes give names such as g_sub[0].u_subch_clk, made plain here
yosys cd $top
foreach port [tee -q -s result.string select -list x:*] {
  set name [string range $port [expr {[string length $top] + 1}] end]
  set plain [string trim [regsub -all {[\[\].]+} $name _] _]
  if { $plain ne $name } {
    yosys rename $name $plain
  }
}
yosys cd

opt_clean -purge
insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)
check -assert -mapped $top
tee -o $::env(LH_SHELL_REPORT) stat -top $top
write_verilog -noattr $::env(LH_SHELL_NETLIST)
