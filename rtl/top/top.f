rtl/top/wp_node_inject.sv
rtl/top/wp_node_eject.sv
rtl/top/wp_axi_port_fence.sv
rtl/top/wp_port_fence_sync.sv
rtl/top/wp_node_ini_port.sv
rtl/top/wp_node_tgt_port.sv
rtl/top/wp_node.sv
rtl/top/wp_noc.sv
