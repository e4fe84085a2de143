// Node attachment checker binding

// Compare the build of the interface checkers with the node's own
`ifndef WP_HAS_CDC
`define WP_HAS_CDC 1
`endif

bind wp_node wp_node_checker #(
    .HAS_CDC          (HAS_CDC),
    .INTERFACE_HAS_CDC(`WP_HAS_CDC)
) u_node_checker (
    .clk_noc            (clk_noc),
    .rst_noc_n          (rst_node_n),
    .node_rtr_flit      (node_rtr_flit),
    .rtr_node_credit    (rtr_node_credit),
    .rtr_node_flit      (rtr_node_flit),
    .node_rtr_credit    (node_rtr_credit),
    .init_node_req_valid(init_node_req_valid),
    .init_node_req_flit (init_node_req_flit),
    .node_init_req_ready(node_init_req_ready),
    .node_init_rsp_valid(node_init_rsp_valid),
    .node_init_rsp_flit (node_init_rsp_flit),
    .init_node_rsp_ready(init_node_rsp_ready),
    .node_targ_req_valid(node_targ_req_valid),
    .node_targ_req_flit (node_targ_req_flit),
    .targ_node_req_ready(targ_node_req_ready),
    .targ_node_rsp_valid(targ_node_rsp_valid),
    .targ_node_rsp_flit (targ_node_rsp_flit),
    .node_targ_rsp_ready(node_targ_rsp_ready)
);
