// Node initiator port

module wp_node_ini_port #(
    parameter type req_t   = wp_axi_pkg::ini256_req_t,
    parameter type rsp_t   = wp_axi_pkg::ini256_rsp_t,
    parameter bit  HAS_CDC = 1'b1
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_clk,
    input logic tile_side_rst_n,

    // Tile state of the minimum build
    input logic direct_tile_live,
    input logic direct_port_enable,

    // Manager port
    input  req_t ini_req,
    output rsp_t ini_rsp,

    // Network side
    output req_t tile_net_req,
    input  rsp_t net_tile_rsp,
    output logic tile_rst_sync_n
);

  // Gate the valids and readies of one side of a port with an enable
  function automatic req_t gate_req(req_t req, logic enable);
    gate_req = req;
    gate_req.aw_valid = req.aw_valid && enable;
    gate_req.w_valid = req.w_valid && enable;
    gate_req.b_ready = req.b_ready && enable;
    gate_req.ar_valid = req.ar_valid && enable;
    gate_req.r_ready = req.r_ready && enable;
  endfunction

  function automatic rsp_t gate_rsp(rsp_t rsp, logic enable);
    gate_rsp = rsp;
    gate_rsp.aw_ready = rsp.aw_ready && enable;
    gate_rsp.w_ready = rsp.w_ready && enable;
    gate_rsp.b_valid = rsp.b_valid && enable;
    gate_rsp.ar_ready = rsp.ar_ready && enable;
    gate_rsp.r_valid = rsp.r_valid && enable;
  endfunction

  // Cross to the network clock, or gate the direct path
  if (HAS_CDC) begin : g_cdc
    logic unused_peer_rst_n;
    logic unused_mgr_empty;
    logic unused_direct;

    wp_axi_cdc #(
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_cdc (
        .mgr_clk       (tile_clk),
        .mgr_rst_n     (tile_side_rst_n),
        .mgr_req       (ini_req),
        .mgr_rsp       (ini_rsp),
        .sub_clk       (clk_noc),
        .sub_rst_n     (rst_noc_n),
        .sub_req       (tile_net_req),
        .sub_rsp       (net_tile_rsp),
        .mgr_peer_rst_n(unused_peer_rst_n),
        .mgr_empty     (unused_mgr_empty),
        .sub_peer_rst_n(tile_rst_sync_n)
    );

    assign unused_direct = ^{direct_tile_live, direct_port_enable};
  end else begin : g_direct
    logic unused_clocks;

    assign tile_net_req = gate_req(ini_req, direct_tile_live);
    assign ini_rsp = gate_rsp(net_tile_rsp, direct_port_enable);

    assign tile_rst_sync_n = direct_tile_live;
    assign unused_clocks = ^{clk_noc, rst_noc_n, tile_clk, tile_side_rst_n};
  end

endmodule
