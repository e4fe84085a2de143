// Write data assembly and write buffer

module wp_ni_init_wbuf
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,
    input logic flush,
    input logic halt,

    // Accepted writes in AW order
    input  logic    req_valid,
    input  req_t    req,
    input  wr_idx_t req_entry,
    output logic    req_ready,

    // W channel
    input  logic              w_valid,
    input  wp_axi_pkg::w256_t w,
    output logic              w_ready,

    // Complete chunk at the head of the buffer
    output logic                   chunk_valid,
    output wr_chunk_t              chunk,
    output logic      [SIDE_W-1:0] chunk_strb,
    input  logic                   chunk_ready,

    // Data flits of the head chunk, one cycle after the read
    input  logic                        data_read,
    input  flit_idx_t                   data_flit,
    output logic      [FLIT_DATA_W-1:0] data
);

  localparam int unsigned NUM_BUFFERS = 2;

  typedef struct packed {
    req_t req;
    wr_idx_t entry;
  } pending_t;

  // Writes waiting for their W data, in AW order
  logic pending_valid;
  logic [WR_IDX_W:0] unused_count;
  logic pending_pop;
  pending_t pending_head;
  pending_t pending_push;

  assign pending_push = '{req: req, entry: req_entry};

  wp_fifo #(
      .data_t(pending_t),
      .DEPTH (WR_ENTRIES)
  ) pending_fifo_i (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (flush),
      .push_valid(req_valid),
      .push_ready(req_ready),
      .push_data (pending_push),
      .pop_valid (pending_valid),
      .pop_ready (pending_pop),
      .pop_data  (pending_head),
      .count     (unused_count)
  );

  // Chunk being assembled
  logic cur_valid_q;
  pending_t cur_q;
  wr_chunk_t cur_chunk_q;
  beat_plan_t plan_q;
  offset_t offset_q;
  offset_t next_offset;
  logic [CHUNK_BEATS_W-1:0] beats_left_q;
  flit_idx_t beat_q;
  logic last_chunk_q;
  burst_walk_t walk_q;

  // Write buffers; their data flits are kept in the RAM
  logic [NUM_BUFFERS-1:0] buf_full_q;
  wr_chunk_t buf_chunk_q[NUM_BUFFERS];
  logic [SIDE_W-1:0] buf_strb_q[NUM_BUFFERS];
  logic fill_sel_q;
  logic drain_sel_q;

  // Next chunk, from the current burst or the next write
  logic w_fire;
  logic chunk_end;
  logic next_from_walk;
  logic next_available;
  logic load_next;
  pending_t next_owner;
  chunk_t next_chunk;
  wr_chunk_t next_desc;

  assign w_ready = cur_valid_q && !buf_full_q[fill_sel_q] && !halt;
  assign w_fire = w_valid && w_ready;
  assign chunk_end = w_fire && (beats_left_q == 8'd1);
  assign next_from_walk = cur_valid_q && !last_chunk_q;
  assign next_available = next_from_walk || pending_valid;
  assign load_next = (!cur_valid_q || chunk_end) && next_available && !halt;
  assign pending_pop = load_next && !next_from_walk;
  assign next_owner = next_from_walk ? cur_q : pending_head;
  assign next_chunk = chunk_of(
      next_from_walk ? walk_q : burst_walk_init(
          pending_head.req.ax.addr,
          pending_head.req.ax.len,
          pending_head.req.ax.size,
          pending_head.req.ax.burst)
  );

  always_comb begin
    next_desc = '0;
    next_desc.entry = next_owner.entry;
    next_desc.tclass = next_owner.req.tclass;
    next_desc.decode_err = next_owner.req.decode_err;
    next_desc.dst = next_owner.req.dst;
    next_desc.ax = next_owner.req.ax;
    next_desc.ax.addr = next_chunk.addr;
    next_desc.ax.len = next_chunk.len;
    next_desc.ax.burst = next_chunk.burst;
    next_desc.data_flits = next_chunk.data_flits;
  end

  // Walk the beats of the chunk
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      cur_valid_q  <= 1'b0;
      beats_left_q <= '0;
    end else if (flush) begin
      cur_valid_q  <= 1'b0;
      beats_left_q <= '0;
    end else if (load_next) begin
      cur_valid_q  <= 1'b1;
      beats_left_q <= next_chunk.plan.beats;
    end else if (chunk_end) begin
      cur_valid_q  <= 1'b0;
      beats_left_q <= '0;
    end else if (w_fire) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (load_next) begin
      cur_q <= next_owner;
      cur_chunk_q <= next_desc;
      plan_q <= next_chunk.plan;
      offset_q <= next_chunk.plan.start;
      beat_q <= '0;
      last_chunk_q <= next_chunk.last;
      walk_q <= next_chunk.next;
    end else if (w_fire) begin
      offset_q <= next_offset;
      beat_q   <= beat_q + 1'b1;
    end
  end

  // Place each beat on its flit and lanes
  flit_idx_t beat_flit_index;
  logic [FLIT_BYTES-1:0] beat_strb;

  assign beat_flit_index = beat_flit(plan_q.mode, plan_q.first_window, offset_q[6:5], beat_q);
  assign beat_strb = w.strb & beat_lanes(plan_q.size, offset_q[LANE_W-1:0]);

  // WLAST is implied by the beat count, and the plan's length lives in another register
  logic unused_w_last;
  assign unused_w_last = ^{w.last, plan_q.beats};

  // Find where the flit under assembly ends. Only a WRAP chunk comes back to a flit it has
  // left, its start flit, on its last beats.
  flit_idx_t next_flit_index;
  flit_idx_t start_flit_index;
  logic flit_done;
  logic wrap_return;
  logic wrap_leave;

  assign next_offset = beat_next(plan_q.size, plan_q.mode, plan_q.wrap_mask, offset_q);
  assign next_flit_index = beat_flit(
      plan_q.mode, plan_q.first_window, next_offset[6:5], beat_q + 1'b1
  );
  assign start_flit_index = beat_flit(plan_q.mode, plan_q.first_window, plan_q.start[6:5], '0);
  assign flit_done = w_fire && (chunk_end || (next_flit_index != beat_flit_index));
  assign wrap_return = flit_done && !chunk_end && (plan_q.mode == MODE_WRAP) &&
      (next_flit_index == start_flit_index);
  assign wrap_leave = flit_done && !chunk_end && (plan_q.mode == MODE_WRAP) &&
      (beat_flit_index == start_flit_index);

  // Merge each beat into the flit under assembly, and write the flit once its last beat is in.
  // The macros have no byte mask, so a WRAP chunk keeps its start flit in a second register
  // until the walk returns to it.
  logic [FLIT_DATA_W-1:0] stage_q;
  logic [FLIT_DATA_W-1:0] wrap_hold_q;
  logic [FLIT_DATA_W-1:0] flit_data;

  always_comb begin
    for (int lane = 0; lane < FLIT_BYTES; lane++) begin
      flit_data[lane*8+:8] = beat_strb[lane] ? w.data[lane*8+:8] : stage_q[lane*8+:8];
    end
  end

  always_ff @(posedge clk_noc) begin
    if (w_fire) begin
      stage_q <= wrap_return ? wrap_hold_q : flit_data;
    end
    if (wrap_leave) begin
      wrap_hold_q <= flit_data;
    end
  end

  wp_ram_1r1w #(
      .DEPTH(NUM_BUFFERS * MAX_DATA_FLITS),
      .WIDTH(FLIT_DATA_W)
  ) data_ram_i (
      .clk         (clk_noc),
      .write_enable(flit_done),
      .write_addr  ({fill_sel_q, beat_flit_index}),
      .write_data  (flit_data),
      .read_enable (data_read),
      .read_addr   ({drain_sel_q, data_flit}),
      .read_data   (data)
  );

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      buf_full_q  <= '0;
      fill_sel_q  <= 1'b0;
      drain_sel_q <= 1'b0;
      for (int i = 0; i < NUM_BUFFERS; i++) begin
        buf_strb_q[i] <= '0;
      end
    end else if (flush) begin
      buf_full_q  <= '0;
      fill_sel_q  <= 1'b0;
      drain_sel_q <= 1'b0;
      for (int i = 0; i < NUM_BUFFERS; i++) begin
        buf_strb_q[i] <= '0;
      end
    end else begin
      if (w_fire) begin
        buf_strb_q[fill_sel_q][beat_flit_index*FLIT_BYTES+:FLIT_BYTES] <=
            buf_strb_q[fill_sel_q][beat_flit_index*FLIT_BYTES+:FLIT_BYTES] | beat_strb;
      end
      if (chunk_end) begin
        buf_full_q[fill_sel_q] <= 1'b1;
        fill_sel_q <= !fill_sel_q;
      end
      if (chunk_ready) begin
        buf_full_q[drain_sel_q] <= 1'b0;
        buf_strb_q[drain_sel_q] <= '0;
        drain_sel_q <= !drain_sel_q;
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (chunk_end) begin
      buf_chunk_q[fill_sel_q] <= cur_chunk_q;
    end
  end

  // Select the head chunk with copies of the drain select, one per group of output bits, so
  // that no select drives all 217 output multiplexers through a deep buffer tree. The copies
  // carry keep so that synthesis does not merge them back into drain_sel_q.
  localparam int unsigned STRB_HALF = SIDE_W / 2;

  (* keep *)logic chunk_sel_q;
  (* keep *)logic strb_low_sel_q;
  (* keep *)logic strb_high_sel_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      chunk_sel_q <= 1'b0;
      strb_low_sel_q <= 1'b0;
      strb_high_sel_q <= 1'b0;
    end else if (flush) begin
      chunk_sel_q <= 1'b0;
      strb_low_sel_q <= 1'b0;
      strb_high_sel_q <= 1'b0;
    end else if (chunk_ready) begin
      chunk_sel_q <= !chunk_sel_q;
      strb_low_sel_q <= !strb_low_sel_q;
      strb_high_sel_q <= !strb_high_sel_q;
    end
  end

  assign chunk_valid = buf_full_q[drain_sel_q];
  assign chunk = buf_chunk_q[chunk_sel_q];
  assign chunk_strb[STRB_HALF-1:0] = buf_strb_q[strb_low_sel_q][STRB_HALF-1:0];
  assign chunk_strb[SIDE_W-1:STRB_HALF] = buf_strb_q[strb_high_sel_q][SIDE_W-1:STRB_HALF];

endmodule
