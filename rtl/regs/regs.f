rtl/regs/wp_regs_node.sv
rtl/regs/wp_regs.sv
