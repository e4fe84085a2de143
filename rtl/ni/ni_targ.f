rtl/ni/wp_ni_targ_pkg.sv
rtl/ni/wp_ni_targ_cmd_queue.sv
rtl/ni/wp_ni_targ_intake.sv
rtl/ni/wp_ni_targ_table.sv
rtl/ni/wp_ni_targ_issue.sv
rtl/ni/wp_ni_targ_wgen.sv
rtl/ni/wp_ni_targ_rdata.sv
rtl/ni/wp_ni_targ_inject.sv
rtl/ni/wp_ni_targ.sv
