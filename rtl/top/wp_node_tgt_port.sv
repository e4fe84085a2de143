// Node target port

module wp_node_tgt_port #(
    parameter type req_t   = wp_axi_pkg::tgt256_req_t,
    parameter type rsp_t   = wp_axi_pkg::tgt256_rsp_t,
    parameter bit  HAS_CDC = 1'b1
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_clk,
    input logic tile_side_rst_n,

    // Tile state of the minimum build
    input logic direct_tile_live,
    input logic direct_port_enable,

    // Network side
    input  req_t net_tile_req,
    output rsp_t tile_net_rsp,
    input  logic net_port_idle,
    output logic tile_rst_sync_n,

    // Port fence handshake of the target interface
    input  logic ni_port_fence,
    output logic port_ni_fenced,
    output logic port_ni_idle,

    // Subordinate port
    output req_t tgt_req,
    input  rsp_t tgt_rsp
);

  req_t fence_req;
  rsp_t fence_rsp;
  req_t port_req;
  rsp_t port_rsp;
  logic port_clk;
  logic port_rst_n;
  logic port_fence_request;
  logic port_fence_active;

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

  // Cross to the tile clock, or gate the direct path
  if (HAS_CDC) begin : g_cdc
    logic unused_peer_rst_n;
    logic unused_direct;
    logic cdc_empty;

    wp_axi_cdc #(
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_cdc (
        .mgr_clk       (clk_noc),
        .mgr_rst_n     (rst_noc_n),
        .mgr_req       (net_tile_req),
        .mgr_rsp       (tile_net_rsp),
        .sub_clk       (tile_clk),
        .sub_rst_n     (tile_side_rst_n),
        .sub_req       (fence_req),
        .sub_rsp       (fence_rsp),
        .mgr_peer_rst_n(tile_rst_sync_n),
        .mgr_empty     (cdc_empty),
        .sub_peer_rst_n(unused_peer_rst_n)
    );

    assign port_ni_idle  = cdc_empty && net_port_idle;
    assign unused_direct = ^{direct_tile_live, direct_port_enable};
  end else begin : g_direct
    assign fence_req = gate_req(net_tile_req, direct_tile_live);
    assign tile_net_rsp = gate_rsp(fence_rsp, direct_tile_live);

    assign tile_rst_sync_n = direct_tile_live;
    assign port_ni_idle = net_port_idle;
  end

  // Fence at the subordinate port
  wp_port_fence_sync #(
      .HAS_CDC(HAS_CDC)
  ) u_port_sync (
      .clk_noc           (clk_noc),
      .rst_noc_n         (rst_noc_n),
      .tile_clk          (tile_clk),
      .tile_side_rst_n   (tile_side_rst_n),
      .tile_rst_sync_n   (tile_rst_sync_n),
      .ni_port_fence     (ni_port_fence),
      .port_ni_fenced    (port_ni_fenced),
      .port_clk          (port_clk),
      .port_rst_n        (port_rst_n),
      .port_fence_request(port_fence_request),
      .port_fence_active (port_fence_active)
  );

  wp_axi_port_fence #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_port_fence (
      .clk          (port_clk),
      .rst_n        (port_rst_n),
      .fence_request(port_fence_request),
      .fence_active (port_fence_active),
      .mgr_req      (fence_req),
      .mgr_rsp      (fence_rsp),
      .sub_req      (port_req),
      .sub_rsp      (port_rsp)
  );

  // Close the port at once in a tile reset, and take nothing from the tile until the
  // interfaces see the reset through their synchronizer
  if (HAS_CDC) begin : g_port_cdc
    assign tgt_req  = port_req;
    assign port_rsp = tgt_rsp;
  end else begin : g_port_direct
    assign tgt_req  = gate_req(port_req, direct_port_enable);
    assign port_rsp = gate_rsp(tgt_rsp, direct_tile_live);
  end

endmodule
