// Router port properties binding

bind wp_router wp_formal_router_checker #(
    .MESH_X   (MESH_X),
    .MESH_Y   (MESH_Y),
    .NODE_ID  (NODE_ID),
    .HOP_LIMIT(HOP_LIMIT)
) u_formal_checker (
    .clk_noc        (clk_noc),
    .rst_noc_n      (rst_noc_n),
    .regs_rtr_cfg   (regs_rtr_cfg),
    .link_rtr_flit  (link_rtr_flit),
    .rtr_link_credit(rtr_link_credit),
    .rtr_link_flit  (rtr_link_flit),
    .link_rtr_credit(link_rtr_credit)
);
