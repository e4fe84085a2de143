# Register block constraints

current_design wp_regs

set clk_period 2222
create_clock -name clk_noc -period $clk_period [get_ports clk_noc]

# Budgets toward the routers and nodes, shared with their constraints
set global_wire [expr $clk_period * 0.10]
set hold_margin 20
set cfg_out [expr $clk_period * 0.90]
set status_in [expr $clk_period * 0.50 + $global_wire]

# The APB bridge and the interrupt controller each take 40 percent of the cycle
set apb_in [expr $clk_period * 0.40]
set apb_out [expr $clk_period * 0.40]

proc constrain_inputs {ports max_delay min_delay} {
  set_input_delay -max $max_delay -clock clk_noc $ports
  set_input_delay -min $min_delay -clock clk_noc $ports
}

proc constrain_outputs {ports max_delay min_delay} {
  set_output_delay -max $max_delay -clock clk_noc $ports
  set_output_delay -min [expr -$min_delay] -clock clk_noc $ports
}

# Apply the budgets
constrain_inputs [get_ports apb_regs_req*] $apb_in $hold_margin
constrain_outputs [get_ports {regs_apb_rsp* irq_error}] $apb_out $hold_margin
constrain_outputs [get_ports {regs_fw_cfg* regs_fw_written regs_rtr_cfg* regs_ini_cfg*}] \
  $cfg_out $hold_margin
constrain_outputs [get_ports {regs_tgt_cfg* regs_tgt_fence_clear*}] $cfg_out $hold_margin
constrain_inputs [get_ports {ni_regs_drain_busy* ni_regs_err* ni_regs_stat* tgt_regs_fenced*}] \
  $status_in $hold_margin

# The reset port is driven by one flop on the network clock in the top level and crosses the die
# like the settings. It clears the block's reset stage, and the release of that flop is timed as
# recovery and removal on every flop of the block.
constrain_inputs [get_ports rst_noc_n] [expr $clk_period * 0.10 + $global_wire] $hold_margin

# Take the skew and jitter of the clock budget out of every check. Hold sees the skew alone,
# because its launch and capture edges are the same edge.
set_clock_uncertainty -setup 100 [all_clocks]
set_clock_uncertainty -hold 50 [all_clocks]
