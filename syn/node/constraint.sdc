# Node block constraints, shared by every node kind

current_design wp_node

set clk_period 2222
set tile_period 3333
create_clock -name clk_noc -period $clk_period [get_ports clk_noc]
create_clock -name tile_clk -period $tile_period [get_ports tile_clk]

# The two clocks are asynchronous and meet only in the clock crossing: a Gray pointer or phase
# flop into the first flop of its synchronizer, and FIFO storage into the pop side. Bound each
# of these paths by one period of the faster clock without clock latency, which keeps the skew
# of a pointer bus within a cycle of either clock and lets a cleared pointer reach its
# synchronizer within a cycle of the phase that follows it. Hold has no edge to check against.
foreach {launch capture} {clk_noc tile_clk tile_clk clk_noc} {
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks $launch] \
    -to [get_clocks $capture]
  set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
}

# Link budget, shared with the router and register block constraints
set link_wire [expr $clk_period * 0.05]
set global_wire [expr $clk_period * 0.10]
set hold_margin 20
set flit_out [expr $clk_period * 0.70]
set flit_in [expr $clk_period - $flit_out + $link_wire]
set return_out [expr $clk_period * 0.90]
set return_in [expr $clk_period - $return_out + $link_wire]

# Settings arrive from register block flops, status leaves by half the cycle
set cfg_in [expr $clk_period * 0.10 + $global_wire]
set status_out [expr $clk_period * 0.50]

# The tile drives and samples its AXI ports with 40 percent of its cycle
set axi_in [expr $tile_period * 0.40]
set axi_out [expr $tile_period * 0.40]

proc constrain_inputs {ports clock max_delay min_delay} {
  set_input_delay -max $max_delay -clock $clock $ports
  set_input_delay -min $min_delay -clock $clock $ports
}

proc constrain_outputs {ports clock max_delay min_delay} {
  set_output_delay -max $max_delay -clock $clock $ports
  set_output_delay -min [expr -$min_delay] -clock $clock $ports
}

# Apply the link budgets of the local port
constrain_outputs [get_ports node_rtr_flit*] clk_noc $flit_out $hold_margin
constrain_inputs [get_ports rtr_node_flit*] clk_noc $flit_in $hold_margin
constrain_outputs [get_ports node_rtr_credit*] clk_noc $return_out $hold_margin
constrain_inputs [get_ports rtr_node_credit*] clk_noc $return_in $hold_margin

# Apply the register block budgets
constrain_inputs [get_ports {regs_ni_cfg* regs_ni_fw* regs_tgt_cfg* regs_tgt_fence_clear*}] \
  clk_noc $cfg_in $hold_margin
constrain_outputs [get_ports {ni_regs_drain_busy* ni_regs_err* ni_regs_stat* tgt_regs_fenced*}] \
  clk_noc $status_out $hold_margin

# Apply the tile budgets
constrain_inputs [get_ports {ini_wide_req* ini_narrow_req* tgt_wide_rsp* tgt_narrow_rsp*}] \
  tile_clk $axi_in $hold_margin
constrain_outputs [get_ports {ini_wide_rsp* ini_narrow_rsp* tgt_wide_req* tgt_narrow_req*}] \
  tile_clk $axi_out $hold_margin

# The node number is tied off at the top level, so it is valid from the start of the cycle
constrain_inputs [get_ports node_id*] clk_noc 0 0

# The network reset port is driven by one flop on the network clock in the top level and crosses
# the die like the settings. It clears the node's reset stage, and the release of that flop is
# timed as recovery and removal on every network flop of the node.
constrain_inputs [get_ports rst_noc_n] clk_noc [expr $clk_period * 0.10 + $global_wire] \
  $hold_margin

# The tile reset is raw, and the network reset reaches the tile side only through the tile reset
# of the crossing. Both enter reset synchronizers that release on their own clock, so these
# paths are false.
constrain_inputs [get_ports tile_rst_n] tile_clk 0 0
set_false_path -from [get_ports tile_rst_n]
set_false_path -from [get_ports rst_noc_n] -to [get_clocks tile_clk]

# Take the skew and jitter of the clock budget out of every check. Hold sees the skew alone,
# because its launch and capture edges are the same edge.
set_clock_uncertainty -setup 100 [all_clocks]
set_clock_uncertainty -hold 50 [all_clocks]
