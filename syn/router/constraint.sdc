# Router block constraints, network clock at 450 MHz

current_design wp_router

set clk_period 2222
create_clock -name clk_noc -period $clk_period [get_ports clk_noc]

# Flits arrive late, after the upstream head register, VC mux and crossbar
set link_in_budget [expr $clk_period * 0.55]
set link_out_budget [expr $clk_period * 0.40]

# Credits and settings come straight from upstream flops
set flop_budget [expr $clk_period * 0.10]

set_input_delay -max $link_in_budget -clock clk_noc [get_ports link_rtr_flit*]
set_input_delay -min 0 -clock clk_noc [get_ports link_rtr_flit*]
set_input_delay -max $flop_budget -clock clk_noc [get_ports {link_rtr_credit* regs_rtr_cfg*}]
set_input_delay -min 0 -clock clk_noc [get_ports {link_rtr_credit* regs_rtr_cfg*}]

set_output_delay -max $link_out_budget -clock clk_noc [get_ports rtr_link_flit*]
set_output_delay -min 0 -clock clk_noc [get_ports rtr_link_flit*]
set_output_delay -max [expr $clk_period * 0.80] -clock clk_noc [get_ports rtr_link_credit*]
set_output_delay -min 0 -clock clk_noc [get_ports rtr_link_credit*]

# The reset is asynchronous and timed after placement
set_false_path -from [get_ports rst_noc_n]
