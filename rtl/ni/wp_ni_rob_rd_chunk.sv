// Read chunking and slot allocation

module wp_ni_rob_rd_chunk
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,
    input logic flush,
    input logic halt,

    // Accepted requests
    input  logic    req_valid,
    input  req_t    req,
    input  rd_idx_t req_entry,
    output logic    req_ready,

    // Slot allocation
    input  logic       alloc_ready,
    input  slot_t      alloc_slot,
    output logic       alloc_valid,
    output slot_desc_t alloc_desc,
    output logic       alloc_first,
    output rd_idx_t    alloc_owner,
    output logic       link_valid,
    output slot_t      link_slot,

    // Table events
    output logic    alloc_first_valid,
    output rd_idx_t alloc_first_entry,
    output logic    alloc_done_valid,
    output rd_idx_t alloc_done_entry,

    // Chunks toward injection, one queue per class
    output logic      [NUM_CLASSES-1:0] chunk_valid,
    output rd_chunk_t [NUM_CLASSES-1:0] chunk,
    input  logic      [NUM_CLASSES-1:0] chunk_ready
);

  typedef struct packed {
    req_t req;
    rd_idx_t entry;
  } pending_t;

  // Accepted requests in acceptance order; the queue holds every table entry, so it never fills
  logic pending_valid;
  logic [RD_IDX_W:0] unused_pending_count;
  logic [NUM_CLASSES-1:0][1:0] unused_queue_count;
  logic pending_pop;
  pending_t pending_head;
  pending_t pending_push;

  assign pending_push = '{req: req, entry: req_entry};

  wp_fifo #(
      .data_t(pending_t),
      .DEPTH (RD_ENTRIES)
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
      .count     (unused_pending_count)
  );

  // Burst walk of the request at the head
  logic walk_active_q;
  burst_walk_t walk_q;
  slot_t prev_slot_q;
  burst_walk_t walk;
  chunk_t next_chunk;
  traffic_class_e chunk_class;
  logic queue_ready;
  logic step;

  assign walk = walk_active_q ? walk_q : burst_walk_init(
      pending_head.req.ax.addr,
      pending_head.req.ax.len,
      pending_head.req.ax.size,
      pending_head.req.ax.burst
  );
  assign next_chunk = chunk_of(walk);
  assign chunk_class = pending_head.req.tclass;

  // Per-class queues toward injection
  logic [NUM_CLASSES-1:0] queue_push_ready;
  rd_chunk_t queue_push;

  always_comb begin
    queue_push = '0;
    queue_push.slot = alloc_slot;
    queue_push.entry = pending_head.entry;
    queue_push.decode_err = pending_head.req.decode_err;
    queue_push.dst = pending_head.req.dst;
    queue_push.ax = pending_head.req.ax;
    queue_push.ax.addr = next_chunk.addr;
    queue_push.ax.len = next_chunk.len;
    queue_push.ax.burst = next_chunk.burst;
    queue_push.data_flits = next_chunk.data_flits;
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_queue
    wp_fifo #(
        .data_t(rd_chunk_t),
        .DEPTH (2)
    ) queue_i (
        .clk       (clk_noc),
        .rst_n     (rst_noc_n),
        .flush     (flush),
        .push_valid(step && (chunk_class == traffic_class_e'(c))),
        .push_ready(queue_push_ready[c]),
        .push_data (queue_push),
        .pop_valid (chunk_valid[c]),
        .pop_ready (chunk_ready[c]),
        .pop_data  (chunk[c]),
        .count     (unused_queue_count[c])
    );
  end

  assign queue_ready = queue_push_ready[chunk_class];
  assign step = pending_valid && !halt && alloc_ready && queue_ready;
  assign pending_pop = step && next_chunk.last;

  // Slot allocation in acceptance order
  assign alloc_valid = step;
  assign alloc_desc = '{plan: next_chunk.plan, last: next_chunk.last, next: '0};
  assign alloc_first = !walk_active_q;
  assign alloc_owner = pending_head.entry;
  assign link_valid = step && walk_active_q;
  assign link_slot = prev_slot_q;

  assign alloc_first_valid = step && !walk_active_q;
  assign alloc_first_entry = pending_head.entry;
  assign alloc_done_valid = step && next_chunk.last;
  assign alloc_done_entry = pending_head.entry;

  // Advance the walk
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      walk_active_q <= 1'b0;
    end else if (flush) begin
      walk_active_q <= 1'b0;
    end else if (step) begin
      walk_active_q <= !next_chunk.last;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (step) begin
      walk_q <= next_chunk.next;
      prev_slot_q <= alloc_slot;
    end
  end

endmodule
