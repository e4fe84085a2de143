rtl/wp_pkg.sv
rtl/wp_axi_pkg.sv
rtl/ni/wp_ni_init_pkg.sv
rtl/common/wp_fifo.sv
rtl/common/wp_fifo_head.sv
rtl/common/wp_rr_arbiter.sv
rtl/common/wp_sync.sv
rtl/common/wp_rst_sync.sv
-f rtl/router/router.f
-f rtl/cdc/cdc.f
-f rtl/ni/ni_init.f
-f rtl/ni/ni_targ.f
-f rtl/regs/regs.f
-f rtl/dwc/dwc.f
-f rtl/top/top.f
