// Width converter write path toward the 64-bit subordinate

module wp_axi_dwc_down_wr #(
    parameter int unsigned STEER_DEPTH = 4,
    parameter int unsigned TRACK_DEPTH = 4
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input  logic                wide_aw_valid,
    input  wp_axi_pkg::tgt_ax_t wide_aw,
    output logic                wide_aw_ready,
    input  logic                wide_w_valid,
    input  wp_axi_pkg::w256_t   wide_w,
    output logic                wide_w_ready,
    output logic                wide_b_valid,
    output wp_axi_pkg::tgt_b_t  wide_b,
    input  logic                wide_b_ready,

    output logic                narrow_aw_valid,
    output wp_axi_pkg::tgt_ax_t narrow_aw,
    input  logic                narrow_aw_ready,
    output logic                narrow_w_valid,
    output wp_axi_pkg::w64_t    narrow_w,
    input  logic                narrow_w_ready,
    input  logic                narrow_b_valid,
    input  wp_axi_pkg::tgt_b_t  narrow_b,
    output logic                narrow_b_ready
);

  localparam int unsigned LANE_ADDR_W = wp_axi_dwc_pkg::LANE_ADDR_W;
  localparam int unsigned LANE_W = wp_axi_dwc_pkg::LANE_W;
  localparam int unsigned NARROW_DATA_W = wp_axi_pkg::NARROW_DATA_W;
  localparam int unsigned NARROW_STRB_W = wp_axi_pkg::NARROW_STRB_W;

  typedef struct packed {
    logic [8:0] expected;
    logic [8:0] received;
    logic [1:0] resp;
  } merge_t;

  logic aw_accept;
  logic issue_valid_q;
  wp_axi_pkg::tgt_ax_t issue_aw_q;
  logic [8:0] issue_remaining_q;
  logic issue_done;
  logic steer_push_ready;
  logic steer_pop_valid;
  logic steer_pop_ready;
  wp_axi_dwc_pkg::steer_t steer_head;
  logic [$clog2(STEER_DEPTH+1)-1:0] steer_count_unused;
  logic track_alloc_ready;
  merge_t track_alloc_info;
  logic track_hit;
  merge_t track_info;
  merge_t track_update;
  logic track_empty_unused;
  wp_axi_dwc_pkg::lane_addr_t w_addr_q;
  logic w_first_q;
  wp_axi_dwc_pkg::lane_addr_t w_addr;
  logic [LANE_W-1:0] w_lane;
  logic w_wide_end;
  logic w_handshake;
  logic b_final;
  logic [1:0] b_resp_merged;
  logic b_handshake;

  // Accept a burst once its issue slot, steering entry and tracker entry are free
  assign issue_done = issue_valid_q && narrow_aw_ready && (issue_remaining_q == 9'd1);
  assign wide_aw_ready = (!issue_valid_q || issue_done) && steer_push_ready && track_alloc_ready;
  assign aw_accept = wide_aw_valid && wide_aw_ready;

  // Issue one 64-bit burst, or one per beat of a split FIXED burst
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      issue_valid_q <= 1'b0;
      issue_remaining_q <= '0;
    end else if (aw_accept) begin
      issue_valid_q <= 1'b1;
      issue_remaining_q <= wp_axi_dwc_pkg::split_count(wide_aw.size, wide_aw.len, wide_aw.burst);
    end else if (issue_valid_q && narrow_aw_ready) begin
      issue_valid_q <= (issue_remaining_q != 9'd1);
      issue_remaining_q <= issue_remaining_q - 1'b1;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (aw_accept) begin
      issue_aw_q <= wp_axi_dwc_pkg::narrow_ax(wide_aw);
    end
  end

  assign narrow_aw_valid = issue_valid_q;
  assign narrow_aw = issue_aw_q;

  // Steering state of every burst whose write data has not finished
  wp_fifo_head #(
      .data_t(wp_axi_dwc_pkg::steer_t),
      .DEPTH (STEER_DEPTH)
  ) u_steer_fifo (
      .clk(clk_noc),
      .rst_n(rst_noc_n),
      .flush(1'b0),
      .push_valid(aw_accept),
      .push_ready(steer_push_ready),
      .push_data(wp_axi_dwc_pkg::steer_of(
          wide_aw.addr[LANE_ADDR_W-1:0], wide_aw.size, wide_aw.len, wide_aw.burst
      )),
      .pop_valid(steer_pop_valid),
      .pop_ready(steer_pop_ready),
      .pop_data(steer_head),
      .count(steer_count_unused)
  );

  // Split each 256-bit beat into the 64-bit beats its address range covers
  assign w_addr = w_first_q ? steer_head.seq.addr : w_addr_q;
  assign w_lane = w_addr[LANE_ADDR_W-1:LANE_ADDR_W-LANE_W];
  assign w_wide_end = wp_axi_dwc_pkg::ends_wide_beat(steer_head.wide_size, w_addr);

  assign narrow_w_valid = wide_w_valid && steer_pop_valid;
  assign narrow_w.data = wide_w.data[w_lane*NARROW_DATA_W+:NARROW_DATA_W];
  assign narrow_w.strb = wide_w.strb[w_lane*NARROW_STRB_W+:NARROW_STRB_W];
  assign narrow_w.last = w_wide_end && (steer_head.split || wide_w.last);
  assign wide_w_ready = narrow_w_ready && steer_pop_valid && w_wide_end;

  assign w_handshake = narrow_w_valid && narrow_w_ready;
  assign steer_pop_ready = w_handshake && w_wide_end && wide_w.last;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      w_addr_q  <= '0;
      w_first_q <= 1'b1;
    end else if (w_handshake) begin
      w_addr_q <= wp_axi_dwc_pkg::next_beat_addr(
          steer_head.seq.size, steer_head.seq.len, steer_head.seq.burst, w_addr
      );
      w_first_q <= narrow_w.last;
    end
  end

  // Merge the responses of a split burst into one B
  assign track_alloc_info.expected = wp_axi_dwc_pkg::split_count(
      wide_aw.size, wide_aw.len, wide_aw.burst
  );
  assign track_alloc_info.received = '0;
  assign track_alloc_info.resp = wp_axi_pkg::RESP_EXOKAY;

  wp_axi_dwc_tracker #(
      .info_t(merge_t),
      .DEPTH (TRACK_DEPTH)
  ) u_tracker (
      .clk_noc      (clk_noc),
      .rst_noc_n    (rst_noc_n),
      .alloc_ready  (track_alloc_ready),
      .alloc_valid  (aw_accept),
      .alloc_id     (wide_aw.id),
      .alloc_info   (track_alloc_info),
      .lookup_id    (narrow_b.id),
      .lookup_hit   (track_hit),
      .lookup_info  (track_info),
      .update_valid (b_handshake && !b_final),
      .update_info  (track_update),
      .release_valid(b_handshake && b_final),
      .empty        (track_empty_unused)
  );

  assign b_final = (track_info.received + 1'b1) == track_info.expected;
  assign b_resp_merged = wp_axi_dwc_pkg::resp_merge(track_info.resp, narrow_b.resp);

  assign wide_b_valid = narrow_b_valid && track_hit && b_final;
  assign wide_b.id = narrow_b.id;
  assign wide_b.resp = b_resp_merged;
  assign narrow_b_ready = track_hit && (!b_final || wide_b_ready);
  assign b_handshake = narrow_b_valid && narrow_b_ready;

  assign track_update.expected = track_info.expected;
  assign track_update.received = track_info.received + 1'b1;
  assign track_update.resp = b_resp_merged;

endmodule
