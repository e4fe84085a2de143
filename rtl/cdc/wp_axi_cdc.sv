// AXI4 port clock crossing

module wp_axi_cdc #(
    parameter type         req_t       = wp_axi_pkg::ini256_req_t,
    parameter type         rsp_t       = wp_axi_pkg::ini256_rsp_t,
    parameter int unsigned AX_DEPTH    = 4,
    parameter int unsigned DATA_DEPTH  = 8,
    parameter int unsigned B_DEPTH     = 4,
    parameter int unsigned SYNC_STAGES = 2
) (
    input  logic mgr_clk,
    input  logic mgr_rst_n,
    input  req_t mgr_req,
    output rsp_t mgr_rsp,
    output logic mgr_peer_rst_n,
    output logic mgr_empty,

    input  logic sub_clk,
    input  logic sub_rst_n,
    output req_t sub_req,
    input  rsp_t sub_rsp,
    output logic sub_peer_rst_n
);

  localparam int unsigned AW_W = $bits(mgr_req.aw);
  localparam int unsigned W_W = $bits(mgr_req.w);
  localparam int unsigned AR_W = $bits(mgr_req.ar);
  localparam int unsigned B_W = $bits(mgr_rsp.b);
  localparam int unsigned R_W = $bits(mgr_rsp.r);

  typedef logic [AW_W-1:0] aw_bits_t;
  typedef logic [W_W-1:0] w_bits_t;
  typedef logic [AR_W-1:0] ar_bits_t;
  typedef logic [B_W-1:0] b_bits_t;
  typedef logic [R_W-1:0] r_bits_t;

  logic mgr_rst_sync_n;
  logic sub_rst_sync_n;
  logic [4:0] mgr_running;
  logic [4:0] sub_running;
  logic [2:0] request_empty;
  logic [1:0] response_empty;
  logic unused_response_empty;
  logic mgr_aw_ready;
  logic mgr_w_ready;
  logic mgr_ar_ready;
  logic mgr_b_valid;
  logic mgr_r_valid;
  b_bits_t mgr_b;
  r_bits_t mgr_r;
  logic sub_aw_valid;
  logic sub_w_valid;
  logic sub_ar_valid;
  logic sub_b_ready;
  logic sub_r_ready;
  aw_bits_t sub_aw;
  w_bits_t sub_w;
  ar_bits_t sub_ar;
  logic mgr_open_q;
  logic sub_open_q;
  logic mgr_open;
  logic sub_open;

  // Release each reset in its own domain
  wp_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_mgr_rst_sync (
      .clk(mgr_clk),
      .rst_async_n(mgr_rst_n),
      .rst_sync_n(mgr_rst_sync_n)
  );

  wp_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sub_rst_sync (
      .clk(sub_clk),
      .rst_async_n(sub_rst_n),
      .rst_sync_n(sub_rst_sync_n)
  );

  // AW: manager to subordinate
  wp_async_fifo #(
      .data_t(aw_bits_t),
      .DEPTH(AX_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_aw_fifo (
      .push_clk(mgr_clk),
      .push_rst_n(mgr_rst_sync_n),
      .push_valid(mgr_req.aw_valid && mgr_open),
      .push_ready(mgr_aw_ready),
      .push_data(mgr_req.aw),
      .push_running(mgr_running[0]),
      .push_empty(request_empty[0]),
      .pop_clk(sub_clk),
      .pop_rst_n(sub_rst_sync_n),
      .pop_valid(sub_aw_valid),
      .pop_ready(sub_rsp.aw_ready && sub_open),
      .pop_data(sub_aw),
      .pop_running(sub_running[0])
  );

  // W: manager to subordinate
  wp_async_fifo #(
      .data_t(w_bits_t),
      .DEPTH(DATA_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_w_fifo (
      .push_clk(mgr_clk),
      .push_rst_n(mgr_rst_sync_n),
      .push_valid(mgr_req.w_valid && mgr_open),
      .push_ready(mgr_w_ready),
      .push_data(mgr_req.w),
      .push_running(mgr_running[1]),
      .push_empty(request_empty[1]),
      .pop_clk(sub_clk),
      .pop_rst_n(sub_rst_sync_n),
      .pop_valid(sub_w_valid),
      .pop_ready(sub_rsp.w_ready && sub_open),
      .pop_data(sub_w),
      .pop_running(sub_running[1])
  );

  // AR: manager to subordinate
  wp_async_fifo #(
      .data_t(ar_bits_t),
      .DEPTH(AX_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_ar_fifo (
      .push_clk(mgr_clk),
      .push_rst_n(mgr_rst_sync_n),
      .push_valid(mgr_req.ar_valid && mgr_open),
      .push_ready(mgr_ar_ready),
      .push_data(mgr_req.ar),
      .push_running(mgr_running[2]),
      .push_empty(request_empty[2]),
      .pop_clk(sub_clk),
      .pop_rst_n(sub_rst_sync_n),
      .pop_valid(sub_ar_valid),
      .pop_ready(sub_rsp.ar_ready && sub_open),
      .pop_data(sub_ar),
      .pop_running(sub_running[2])
  );

  // B: subordinate to manager
  wp_async_fifo #(
      .data_t(b_bits_t),
      .DEPTH(B_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_b_fifo (
      .push_clk(sub_clk),
      .push_rst_n(sub_rst_sync_n),
      .push_valid(sub_rsp.b_valid && sub_open),
      .push_ready(sub_b_ready),
      .push_data(sub_rsp.b),
      .push_running(sub_running[3]),
      .push_empty(response_empty[0]),
      .pop_clk(mgr_clk),
      .pop_rst_n(mgr_rst_sync_n),
      .pop_valid(mgr_b_valid),
      .pop_ready(mgr_req.b_ready && mgr_open),
      .pop_data(mgr_b),
      .pop_running(mgr_running[3])
  );

  // R: subordinate to manager
  wp_async_fifo #(
      .data_t(r_bits_t),
      .DEPTH(DATA_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_r_fifo (
      .push_clk(sub_clk),
      .push_rst_n(sub_rst_sync_n),
      .push_valid(sub_rsp.r_valid && sub_open),
      .push_ready(sub_r_ready),
      .push_data(sub_rsp.r),
      .push_running(sub_running[4]),
      .push_empty(response_empty[1]),
      .pop_clk(mgr_clk),
      .pop_rst_n(mgr_rst_sync_n),
      .pop_valid(mgr_r_valid),
      .pop_ready(mgr_req.r_ready && mgr_open),
      .pop_data(mgr_r),
      .pop_running(mgr_running[4])
  );

  // Assemble the bundles
  always_comb begin
    mgr_rsp = '0;
    mgr_rsp.aw_ready = mgr_aw_ready && mgr_open;
    mgr_rsp.w_ready = mgr_w_ready && mgr_open;
    mgr_rsp.b_valid = mgr_b_valid && mgr_open;
    mgr_rsp.b = mgr_b;
    mgr_rsp.ar_ready = mgr_ar_ready && mgr_open;
    mgr_rsp.r_valid = mgr_r_valid && mgr_open;
    mgr_rsp.r = mgr_r;
  end

  always_comb begin
    sub_req = '0;
    sub_req.aw_valid = sub_aw_valid && sub_open;
    sub_req.aw = sub_aw;
    sub_req.w_valid = sub_w_valid && sub_open;
    sub_req.w = sub_w;
    sub_req.b_ready = sub_b_ready && sub_open;
    sub_req.ar_valid = sub_ar_valid && sub_open;
    sub_req.ar = sub_ar;
    sub_req.r_ready = sub_r_ready && sub_open;
  end

  // A side opens once all five of its halves run, and its peer counts as in reset
  // until then. Gating every handshake with the same open signal makes the ports of a
  // side open together, in the cycle its peer reset output rises.
  always_ff @(posedge mgr_clk or negedge mgr_rst_sync_n) begin
    if (!mgr_rst_sync_n) begin
      mgr_open_q <= 1'b0;
    end else begin
      mgr_open_q <= &mgr_running;
    end
  end

  always_ff @(posedge sub_clk or negedge sub_rst_sync_n) begin
    if (!sub_rst_sync_n) begin
      sub_open_q <= 1'b0;
    end else begin
      sub_open_q <= &sub_running;
    end
  end

  // Close a side as soon as its first half stops, so a valid never falls while
  // the units behind the side still see the peer running
  assign mgr_open = mgr_open_q && &mgr_running;
  assign sub_open = sub_open_q && &sub_running;
  assign mgr_peer_rst_n = mgr_open;
  assign sub_peer_rst_n = sub_open;

  // Report the request FIFOs drained once the subordinate side has popped every entry
  assign mgr_empty = &request_empty;
  assign unused_response_empty = ^response_empty;

endmodule
