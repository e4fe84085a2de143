rtl/common/wp_rst_stage.sv
rtl/common/wp_reg_array.sv
rtl/common/wp_link_buf.sv
rtl/router/wp_router_prio_arb.sv
rtl/router/wp_router_input.sv
rtl/router/wp_router_alloc.sv
rtl/router/wp_router_setup.sv
rtl/router/wp_router_credit.sv
rtl/router/wp_router_bypass.sv
rtl/router/wp_router_xbar.sv
rtl/router/wp_router.sv
rtl/router/wp_mesh.sv
