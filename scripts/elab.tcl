# Elaboration check
set file_list [lindex $argv 0]
set params {}
foreach param [lindex $argv 1] {
  lappend params -G $param
}
yosys read_slang -f $file_list --top wp_noc {*}$params
yosys hierarchy -check -top wp_noc
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
