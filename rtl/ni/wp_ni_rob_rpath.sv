// Read data path from the slots to the R channel

module wp_ni_rob_rpath
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,
    input logic flush,
    input logic halt,

    // Entry selection
    input  logic                          pick_valid,
    input  rd_idx_t                       pick_entry,
    input  slot_t                         pick_slot,
    input  logic           [INI_ID_W-1:0] pick_id,
    input  traffic_class_e                pick_class,
    input  logic           [  TIME_W-1:0] pick_time,
    output logic                          pick_take,
    output logic                          finish_valid,
    output rd_idx_t                       finish_entry,

    // Slot state
    output slot_t                         state_slot,
    input  logic                          state_filled,
    input  logic                          state_local,
    input  logic       [             1:0] state_local_resp,
    output slot_t                         desc_slot,
    input  slot_desc_t                    desc,
    output slot_t                         codes_slot,
    output flit_idx_t                     codes_flit,
    input  logic       [FLIT_CODES_W-1:0] codes,
    output logic                          release_valid,
    output slot_t                         release_slot,

    // Data RAM read port
    output logic                   ram_read,
    output logic [ RAM_ADDR_W-1:0] ram_addr,
    input  logic [FLIT_DATA_W-1:0] ram_data,

    // Completion accounting
    input logic [NUM_CLASSES-1:0] stat_ready,

    // R channel
    output logic                               r_valid,
    output wp_axi_pkg::ini_r256_t              r,
    input  logic                               r_ready,
    output traffic_class_e                     r_class,
    output logic                  [TIME_W-1:0] r_time
);

  localparam int unsigned R_DEPTH = 4;

  typedef enum logic [1:0] {
    R_IDLE  = 2'd0,
    R_LOAD  = 2'd1,
    R_BEATS = 2'd2
  } r_state_e;

  typedef struct packed {
    wp_axi_pkg::ini_r256_t r;
    traffic_class_e tclass;
    logic [TIME_W-1:0] time_stamp;
  } r_entry_t;

  // Transaction and chunk being read
  r_state_e state_q;
  rd_idx_t entry_q;
  logic [INI_ID_W-1:0] id_q;
  traffic_class_e class_q;
  logic [TIME_W-1:0] time_q;
  slot_t slot_q;
  slot_desc_t desc_q;
  offset_t offset_q;
  logic [CHUNK_BEATS_W-1:0] beats_left_q;
  flit_idx_t beat_q;

  // Read stage
  logic read_valid_q;
  logic [FLIT_BYTES-1:0] read_lanes_q;
  logic read_last_q;
  logic read_local_q;
  logic [1:0] read_local_resp_q;
  logic [FLIT_CODES_W-1:0] read_codes_q;
  logic [INI_ID_W-1:0] read_id_q;
  traffic_class_e read_class_q;
  logic [TIME_W-1:0] read_time_q;

  // Output queue
  logic [$clog2(R_DEPTH+1)-1:0] queue_count;
  logic queue_push;
  r_entry_t queue_push_data;
  r_entry_t queue_head;
  logic queue_valid;
  logic unused_push_ready;

  // Issue one beat per cycle once its slot is filled
  logic chunk_last_beat;
  logic txn_last_beat;
  logic space;
  logic issue;
  flit_idx_t issue_flit;

  assign chunk_last_beat = (beats_left_q == 8'd1);
  assign txn_last_beat = chunk_last_beat && desc_q.last;
  assign space = (32'(queue_count) + 32'(read_valid_q)) < R_DEPTH;
  assign issue = (state_q == R_BEATS) && !halt && state_filled && space &&
      (!txn_last_beat || stat_ready[class_q]);
  assign issue_flit = beat_flit(desc_q.plan.mode, desc_q.plan.first_window, offset_q[6:5], beat_q);

  assign state_slot = slot_q;
  assign desc_slot = (state_q == R_LOAD) ? slot_q : desc_q.next;
  assign codes_slot = slot_q;
  assign codes_flit = issue_flit;
  assign ram_read = issue && !state_local;
  assign ram_addr = {slot_q, issue_flit};

  assign release_valid = issue && chunk_last_beat;
  assign release_slot = slot_q;
  assign finish_valid = issue && txn_last_beat;
  assign finish_entry = entry_q;

  assign pick_take = pick_valid && !halt && !flush &&
      ((state_q == R_IDLE) || (issue && txn_last_beat));

  // Sequence transactions and chunks
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      state_q <= R_IDLE;
      beats_left_q <= '0;
    end else if (flush) begin
      state_q <= R_IDLE;
      beats_left_q <= '0;
    end else begin
      case (state_q)
        R_IDLE: begin
          if (pick_take) state_q <= R_LOAD;
        end
        R_LOAD: begin
          state_q <= R_BEATS;
          beats_left_q <= desc.plan.beats;
        end
        default: begin
          if (issue) begin
            if (txn_last_beat) begin
              state_q <= pick_take ? R_LOAD : R_IDLE;
            end else if (chunk_last_beat) begin
              beats_left_q <= desc.plan.beats;
            end else begin
              beats_left_q <= beats_left_q - 1'b1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_noc) begin
    if (pick_take) begin
      entry_q <= pick_entry;
      id_q <= pick_id;
      class_q <= pick_class;
      time_q <= pick_time;
      slot_q <= pick_slot;
    end else if (state_q == R_LOAD || (issue && chunk_last_beat)) begin
      desc_q   <= desc;
      offset_q <= desc.plan.start;
      beat_q   <= '0;
      if (state_q != R_LOAD) slot_q <= desc_q.next;
    end else if (issue) begin
      offset_q <= beat_next(desc_q.plan.size, desc_q.plan.mode, desc_q.plan.wrap_mask, offset_q);
      beat_q   <= beat_q + 1'b1;
    end
  end

  // Register the beat beside the RAM read
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      read_valid_q <= 1'b0;
    end else if (flush) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  // Load the beat registers in every beat cycle, not on issue alone. Issue settles late behind
  // state_filled, and 77 enable loads would put the outputs it drives behind a buffer tree. The
  // registers are read only in the cycle after an issue, behind read_valid_q.
  always_ff @(posedge clk_noc) begin
    if (state_q == R_BEATS) begin
      read_lanes_q <= beat_lanes(desc_q.plan.size, offset_q[LANE_W-1:0]);
      read_last_q <= txn_last_beat;
      read_local_q <= state_local;
      read_local_resp_q <= state_local_resp;
      read_codes_q <= codes;
      read_id_q <= id_q;
      read_class_q <= class_q;
      read_time_q <= time_q;
    end
  end

  // Merge word codes of the beat and clear unused lanes
  logic [FLIT_DATA_W-1:0] beat_data;
  rank_t beat_rank;

  always_comb begin
    beat_rank = '0;
    for (int word = 0; word < FLIT_WORDS; word++) begin
      if (|read_lanes_q[word*4+:4]) begin
        beat_rank = rank_max(beat_rank, resp_rank(read_codes_q[word*2+:2]));
      end
    end
    for (int lane = 0; lane < FLIT_BYTES; lane++) begin
      beat_data[lane*8+:8] = (read_lanes_q[lane] && !read_local_q) ? ram_data[lane*8+:8] : 8'h00;
    end
  end

  always_comb begin
    queue_push_data = '0;
    queue_push_data.r.id = read_id_q;
    queue_push_data.r.data = beat_data;
    queue_push_data.r.resp = read_local_q ? read_local_resp_q : rank_resp(beat_rank);
    queue_push_data.r.last = read_last_q;
    queue_push_data.tclass = read_class_q;
    queue_push_data.time_stamp = read_time_q;
  end
  assign queue_push = read_valid_q;

  wp_fifo #(
      .data_t(r_entry_t),
      .DEPTH (R_DEPTH)
  ) r_fifo_i (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (flush),
      .push_valid(queue_push),
      .push_ready(unused_push_ready),
      .push_data (queue_push_data),
      .pop_valid (queue_valid),
      .pop_ready (r_ready),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  assign r_valid = queue_valid;
  assign r = queue_head.r;
  assign r_class = queue_head.tclass;
  assign r_time = queue_head.time_stamp;

endmodule
