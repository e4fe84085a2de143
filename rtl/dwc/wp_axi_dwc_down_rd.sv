// Width converter read path toward the 64-bit subordinate

module wp_axi_dwc_down_rd #(
    parameter int unsigned TRACK_DEPTH = 4
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input  logic                  wide_ar_valid,
    input  wp_axi_pkg::tgt_ax_t   wide_ar,
    output logic                  wide_ar_ready,
    output logic                  wide_r_valid,
    output wp_axi_pkg::tgt_r256_t wide_r,
    input  logic                  wide_r_ready,

    output logic                 narrow_ar_valid,
    output wp_axi_pkg::tgt_ax_t  narrow_ar,
    input  logic                 narrow_ar_ready,
    input  logic                 narrow_r_valid,
    input  wp_axi_pkg::tgt_r64_t narrow_r,
    output logic                 narrow_r_ready
);

  localparam int unsigned LANE_ADDR_W = wp_axi_dwc_pkg::LANE_ADDR_W;
  localparam int unsigned LANE_W = wp_axi_dwc_pkg::LANE_W;
  localparam int unsigned NARROW_DATA_W = wp_axi_pkg::NARROW_DATA_W;
  localparam int unsigned WIDE_DATA_W = wp_axi_pkg::WIDE_DATA_W;

  typedef struct packed {
    wp_axi_dwc_pkg::steer_t steer;
    logic [8:0] expected;
    logic [8:0] received;
  } pack_t;

  logic ar_split;
  logic ar_accept;
  logic issue_valid_q;
  wp_axi_pkg::tgt_ax_t issue_ar_q;
  logic [8:0] issue_remaining_q;
  logic issue_done;
  logic split_live_q;
  logic track_alloc_ready;
  pack_t track_alloc_info;
  logic track_hit;
  pack_t track_info;
  pack_t track_update;
  logic track_empty;
  wp_axi_dwc_pkg::lane_addr_t r_addr_q;
  logic r_first_q;
  wp_axi_dwc_pkg::lane_addr_t r_addr;
  logic [LANE_W-1:0] r_lane;
  logic r_wide_end;
  logic r_final;
  logic r_handshake;
  logic [WIDE_DATA_W-1:0] r_data_placed;
  logic [WIDE_DATA_W-1:0] r_data_acc_q;
  logic [1:0] r_resp_acc_q;
  logic [1:0] r_resp_merged;

  // Serialize split FIXED reads, whose 64-bit bursts must not interleave with other IDs
  assign ar_split = wp_axi_dwc_pkg::is_split(wide_ar.size, wide_ar.burst);
  assign issue_done = issue_valid_q && narrow_ar_ready && (issue_remaining_q == 9'd1);
  assign wide_ar_ready = (!issue_valid_q || issue_done) && track_alloc_ready && !split_live_q &&
      (!ar_split || (track_empty && !issue_valid_q));
  assign ar_accept = wide_ar_valid && wide_ar_ready;

  // Issue one 64-bit burst, or one per beat of a split FIXED burst
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      issue_valid_q <= 1'b0;
      issue_remaining_q <= '0;
    end else if (ar_accept) begin
      issue_valid_q <= 1'b1;
      issue_remaining_q <= wp_axi_dwc_pkg::split_count(wide_ar.size, wide_ar.len, wide_ar.burst);
    end else if (issue_valid_q && narrow_ar_ready) begin
      issue_valid_q <= (issue_remaining_q != 9'd1);
      issue_remaining_q <= issue_remaining_q - 1'b1;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (ar_accept) begin
      issue_ar_q <= wp_axi_dwc_pkg::narrow_ax(wide_ar);
    end
  end

  assign narrow_ar_valid = issue_valid_q;
  assign narrow_ar = issue_ar_q;

  // Track outstanding bursts by ID, oldest first
  assign track_alloc_info.steer = wp_axi_dwc_pkg::steer_of(
      wide_ar.addr[LANE_ADDR_W-1:0], wide_ar.size, wide_ar.len, wide_ar.burst
  );
  assign track_alloc_info.expected = wp_axi_dwc_pkg::split_count(
      wide_ar.size, wide_ar.len, wide_ar.burst
  );
  assign track_alloc_info.received = '0;

  wp_axi_dwc_tracker #(
      .info_t(pack_t),
      .DEPTH (TRACK_DEPTH)
  ) u_tracker (
      .clk_noc      (clk_noc),
      .rst_noc_n    (rst_noc_n),
      .alloc_ready  (track_alloc_ready),
      .alloc_valid  (ar_accept),
      .alloc_id     (wide_ar.id),
      .alloc_info   (track_alloc_info),
      .lookup_id    (narrow_r.id),
      .lookup_hit   (track_hit),
      .lookup_info  (track_info),
      .update_valid (r_handshake && narrow_r.last && !r_final),
      .update_info  (track_update),
      .release_valid(r_handshake && narrow_r.last && r_final),
      .empty        (track_empty)
  );

  assign track_update.steer = track_info.steer;
  assign track_update.expected = track_info.expected;
  assign track_update.received = track_info.received + 1'b1;
  assign r_final = (track_info.received + 1'b1) == track_info.expected;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      split_live_q <= 1'b0;
    end else if (ar_accept && ar_split) begin
      split_live_q <= 1'b1;
    end else if (r_handshake && narrow_r.last && r_final && track_info.steer.split) begin
      split_live_q <= 1'b0;
    end
  end

  // Pack 64-bit beats onto the lanes of their addresses
  assign r_addr = r_first_q ? track_info.steer.seq.addr : r_addr_q;
  assign r_lane = r_addr[LANE_ADDR_W-1:LANE_ADDR_W-LANE_W];
  assign r_wide_end = wp_axi_dwc_pkg::ends_wide_beat(
      track_info.steer.wide_size, r_addr
  ) || narrow_r.last;
  assign r_data_placed = WIDE_DATA_W'(narrow_r.data) << (r_lane * NARROW_DATA_W);
  assign r_resp_merged = wp_axi_dwc_pkg::resp_merge(r_resp_acc_q, narrow_r.resp);

  assign wide_r_valid = narrow_r_valid && track_hit && r_wide_end;
  assign wide_r.id = narrow_r.id;
  assign wide_r.data = r_data_acc_q | r_data_placed;
  assign wide_r.resp = r_resp_merged;
  assign wide_r.last = narrow_r.last && r_final;
  assign narrow_r_ready = track_hit && (!r_wide_end || wide_r_ready);
  assign r_handshake = narrow_r_valid && narrow_r_ready;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      r_addr_q <= '0;
      r_first_q <= 1'b1;
      r_data_acc_q <= '0;
      r_resp_acc_q <= wp_axi_pkg::RESP_EXOKAY;
    end else if (r_handshake) begin
      r_addr_q <= wp_axi_dwc_pkg::next_beat_addr(
          track_info.steer.seq.size, track_info.steer.seq.len, track_info.steer.seq.burst, r_addr
      );
      r_first_q <= narrow_r.last;
      r_data_acc_q <= r_wide_end ? '0 : (r_data_acc_q | r_data_placed);
      r_resp_acc_q <= r_wide_end ? wp_axi_pkg::RESP_EXOKAY : r_resp_merged;
    end
  end

endmodule
