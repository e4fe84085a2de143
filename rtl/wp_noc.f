rtl/wp_pkg.sv
rtl/wp_axi_pkg.sv
rtl/common/wp_fifo.sv
rtl/common/wp_rr_arbiter.sv
-f rtl/router/router.f
-f rtl/top/top.f
