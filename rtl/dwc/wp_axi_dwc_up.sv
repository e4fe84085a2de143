// Width converter toward the initiator interface

module wp_axi_dwc_up #(
    parameter int unsigned STEER_DEPTH = 4
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input  wp_axi_pkg::ini64_req_t tile_dwc_req,
    output wp_axi_pkg::ini64_rsp_t dwc_tile_rsp,

    output wp_axi_pkg::ini256_req_t dwc_ni_req,
    input  wp_axi_pkg::ini256_rsp_t ni_dwc_rsp
);

  localparam int unsigned NUM_LANES = wp_axi_dwc_pkg::NUM_LANES;
  localparam int unsigned LANE_W = wp_axi_dwc_pkg::LANE_W;
  localparam int unsigned NARROW_DATA_W = wp_axi_pkg::NARROW_DATA_W;
  localparam int unsigned NARROW_STRB_W = wp_axi_pkg::NARROW_STRB_W;
  localparam int unsigned LANE_ADDR_W = wp_axi_dwc_pkg::LANE_ADDR_W;

  wp_axi_dwc_pkg::beat_seq_t steer_push_seq;
  logic steer_push_valid;
  logic steer_push_ready;
  logic steer_pop_valid;
  logic steer_pop_ready;
  wp_axi_dwc_pkg::beat_seq_t steer_head;
  logic [$clog2(STEER_DEPTH+1)-1:0] steer_count_unused;
  wp_axi_dwc_pkg::lane_addr_t w_addr_q;
  logic w_first_q;
  wp_axi_dwc_pkg::lane_addr_t w_addr;
  logic [LANE_W-1:0] w_lane;
  logic w_handshake;
  logic [NARROW_DATA_W-1:0] r_data_folded;

  // Address channels pass unchanged, keeping AxSIZE as a narrow transfer
  assign steer_push_seq.addr = tile_dwc_req.aw.addr[LANE_ADDR_W-1:0];
  assign steer_push_seq.size = tile_dwc_req.aw.size;
  assign steer_push_seq.len = tile_dwc_req.aw.len;
  assign steer_push_seq.burst = tile_dwc_req.aw.burst;
  assign steer_push_valid = tile_dwc_req.aw_valid && ni_dwc_rsp.aw_ready;

  assign dwc_ni_req.aw_valid = tile_dwc_req.aw_valid && steer_push_ready;
  assign dwc_ni_req.aw = tile_dwc_req.aw;
  assign dwc_tile_rsp.aw_ready = ni_dwc_rsp.aw_ready && steer_push_ready;

  assign dwc_ni_req.ar_valid = tile_dwc_req.ar_valid;
  assign dwc_ni_req.ar = tile_dwc_req.ar;
  assign dwc_tile_rsp.ar_ready = ni_dwc_rsp.ar_ready;

  // Keep the beat sequence of every write whose data has not finished
  wp_fifo_head #(
      .data_t(wp_axi_dwc_pkg::beat_seq_t),
      .DEPTH (STEER_DEPTH)
  ) u_steer_fifo (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (1'b0),
      .push_valid(steer_push_valid),
      .push_ready(steer_push_ready),
      .push_data (steer_push_seq),
      .pop_valid (steer_pop_valid),
      .pop_ready (steer_pop_ready),
      .pop_data  (steer_head),
      .count     (steer_count_unused)
  );

  // Steer write data and strobes onto the lanes of each beat's address
  assign w_addr = w_first_q ? steer_head.addr : w_addr_q;
  assign w_lane = w_addr[LANE_ADDR_W-1:LANE_ADDR_W-LANE_W];

  assign dwc_ni_req.w_valid = tile_dwc_req.w_valid && steer_pop_valid;
  assign dwc_ni_req.w.data = {NUM_LANES{tile_dwc_req.w.data}};
  assign dwc_ni_req.w.strb = wp_axi_pkg::WIDE_STRB_W'(tile_dwc_req.w.strb) << (w_lane * NARROW_STRB_W);
  assign dwc_ni_req.w.last = tile_dwc_req.w.last;
  assign dwc_tile_rsp.w_ready = ni_dwc_rsp.w_ready && steer_pop_valid;

  assign w_handshake = tile_dwc_req.w_valid && steer_pop_valid && ni_dwc_rsp.w_ready;
  assign steer_pop_ready = w_handshake && tile_dwc_req.w.last;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      w_addr_q  <= '0;
      w_first_q <= 1'b1;
    end else if (w_handshake) begin
      w_addr_q <= wp_axi_dwc_pkg::next_beat_addr(
          steer_head.size, steer_head.len, steer_head.burst, w_addr
      );
      w_first_q <= tile_dwc_req.w.last;
    end
  end

  // Fold read lanes; the initiator interface returns zero outside each beat's lanes
  always_comb begin
    r_data_folded = '0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      r_data_folded |= ni_dwc_rsp.r.data[lane*NARROW_DATA_W+:NARROW_DATA_W];
    end
  end

  assign dwc_tile_rsp.r_valid = ni_dwc_rsp.r_valid;
  assign dwc_tile_rsp.r.id = ni_dwc_rsp.r.id;
  assign dwc_tile_rsp.r.data = r_data_folded;
  assign dwc_tile_rsp.r.resp = ni_dwc_rsp.r.resp;
  assign dwc_tile_rsp.r.last = ni_dwc_rsp.r.last;
  assign dwc_ni_req.r_ready = tile_dwc_req.r_ready;

  // Write responses pass unchanged
  assign dwc_tile_rsp.b_valid = ni_dwc_rsp.b_valid;
  assign dwc_tile_rsp.b = ni_dwc_rsp.b;
  assign dwc_ni_req.b_ready = tile_dwc_req.b_ready;

endmodule
