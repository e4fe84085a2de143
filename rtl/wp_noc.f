rtl/wp_pkg.sv
rtl/wp_axi_pkg.sv
rtl/common/wp_fifo.sv
rtl/common/wp_rr_arbiter.sv
-f rtl/top/top.f
