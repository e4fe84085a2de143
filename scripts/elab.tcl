# Elaboration check
set file_list [lindex $argv 0]
set mode [lindex $argv 1]
set params {}
foreach param [lindex $argv 2] {
  lappend params -G $param
}

# Read and elaborate the whole design
yosys read_slang -f $file_list --top wp_noc {*}$params
yosys hierarchy -check -top wp_noc

# Look for latches, loops and bad nets on the flattened netlist
if {$mode eq "check"} {
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys check -assert
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
}
