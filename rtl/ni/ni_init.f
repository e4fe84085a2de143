rtl/common/wp_ram_1r1w.sv
rtl/ni/wp_ni_init_decode.sv
rtl/ni/wp_ni_init_fw.sv
rtl/ni/wp_qos_reg.sv
rtl/ni/wp_ni_init_inject.sv
rtl/ni/wp_ni_init_wbuf.sv
rtl/ni/wp_ni_init_stat.sv
rtl/ni/wp_ni_rob_rd_table.sv
rtl/ni/wp_ni_rob_rd_chunk.sv
rtl/ni/wp_ni_rob_slots.sv
rtl/ni/wp_ni_rob_wr_table.sv
rtl/ni/wp_ni_rob_rsp.sv
rtl/ni/wp_ni_rob_rpath.sv
rtl/ni/wp_ni_init.sv
