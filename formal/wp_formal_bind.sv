// Router port properties binding

bind wp_router wp_formal_router_checker #(
    .MESH_X   (MESH_X),
    .MESH_Y   (MESH_Y),
    .HOP_LIMIT(HOP_LIMIT)
) u_formal_checker (
    .clk_noc              (clk_noc),
    .rst_noc_n            (rst_router_n),
    .router_x             (router_x),
    .router_y             (router_y),
    .regs_rtr_cfg         (regs_rtr_cfg),
    .link_rtr_flit        (link_rtr_flit),
    .rtr_link_credit      (rtr_link_credit),
    .rtr_link_flit        (rtr_link_flit),
    .link_rtr_credit      (link_rtr_credit),
    .rtr_link_ssr         (rtr_link_ssr),
    .link_rtr_ssr         (link_rtr_ssr),
    .rtr_link_token       (rtr_link_token),
    .router_pass_q        (bypass_input_pass_q),
    .router_pass_vc_q     (bypass_expect_vc_q),
    .router_expect_valid_q(bypass_expect_valid_q),
    .router_expect_cut_q  (bypass_expect_cut_q),
    .router_expect_head_q (bypass_expect_head_q),
    .router_expect_tail_q (bypass_expect_tail_q)
);

// Order invariants are proof aids only, see the watched-path invariants of the wrapper
`ifdef FORMAL
bind wp_router wp_formal_order_inv #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_formal_order (
    .clk_noc  (clk_noc),
    .rst_noc_n(rst_router_n),
    .router_x (router_x),
    .router_y (router_y)
);
`endif
