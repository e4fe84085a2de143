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

    // Chunks toward injection, one queue per class
    output logic      [NUM_CLASSES-1:0] chunk_valid,
    output rd_chunk_t [NUM_CLASSES-1:0] chunk,
    input  logic      [NUM_CLASSES-1:0] chunk_ready
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam int unsigned READY_DEPTH = 3;
  localparam int unsigned READY_COUNT_W = $clog2(READY_DEPTH + 1);

  typedef struct packed {
    req_t req;
    rd_idx_t entry;
  } ready_t;

  // Requests by table entry. An entry is reused only after its read has left the walk, and
  // the RAM is read only for entries written in an earlier cycle.
  logic req_read;
  rd_idx_t req_read_entry;
  req_t req_read_data;

  wp_ram_1r1w #(
      .DEPTH(RD_ENTRIES),
      .WIDTH($bits(req_t))
  ) req_ram_i (
      .clk         (clk_noc),
      .write_enable(req_valid && req_ready),
      .write_addr  (req_entry),
      .write_data  (req),
      .read_enable (req_read),
      .read_addr   (req_read_entry),
      .read_data   (req_read_data)
  );

  // Walk each class on its own, so a class held at injection never stops the other
  logic [NUM_CLASSES-1:0] want;
  logic [NUM_CLASSES-1:0] step;
  logic [NUM_CLASSES-1:0] pending_push_ready;
  logic [NUM_CLASSES-1:0] pending_valid;
  rd_idx_t [NUM_CLASSES-1:0] pending_head;
  logic [NUM_CLASSES-1:0] read_want;
  logic [NUM_CLASSES-1:0] read_grant;
  logic read_valid_q;
  traffic_class_e read_class_q;
  rd_idx_t read_entry_q;
  logic [NUM_CLASSES-1:0] walk_active_q;
  rd_chunk_t [NUM_CLASSES-1:0] queue_push;
  chunk_t [NUM_CLASSES-1:0] next_chunk;
  slot_t [NUM_CLASSES-1:0] prev_slot_q;
  rd_idx_t [NUM_CLASSES-1:0] walk_entry;

  assign req_ready = pending_push_ready[req.tclass];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic class_push;
    logic read_in_flight;
    logic direct;
    logic ready_valid;
    logic [READY_COUNT_W-1:0] ready_count;
    ready_t ready_push_data;
    ready_t ready_head;
    logic unused_ready_push_ready;
    req_t walk_req;

    // Pass a request straight to the walk when nothing of its class waits for the RAM
    assign class_push = req_valid && req_ready && (req.tclass == traffic_class_e'(c));
    assign read_in_flight = read_valid_q && (read_class_q == traffic_class_e'(c));
    assign direct = class_push && !pending_valid[c] && !read_in_flight &&
        (ready_count != READY_COUNT_W'(READY_DEPTH));

    // Accepted entries of this class in acceptance order; the queue holds every table entry
    logic [RD_IDX_W:0] unused_pending_count;

    wp_fifo #(
        .data_t(rd_idx_t),
        .DEPTH (RD_ENTRIES)
    ) pending_fifo_i (
        .clk       (clk_noc),
        .rst_n     (rst_noc_n),
        .flush     (flush),
        .push_valid(class_push && !direct),
        .push_ready(pending_push_ready[c]),
        .push_data (req_entry),
        .pop_valid (pending_valid[c]),
        .pop_ready (read_grant[c]),
        .pop_data  (pending_head[c]),
        .count     (unused_pending_count)
    );

    // Count the read in flight, so the ready queue always has room for its data
    assign read_want[c] = pending_valid[c] && !flush &&
        ((32'(ready_count) + 32'(read_in_flight)) < READY_DEPTH);

    // Requests ready for the walk
    assign ready_push_data = direct ?
        '{req: req, entry: req_entry} :
        '{req: req_read_data, entry: read_entry_q};

    wp_fifo #(
        .data_t(ready_t),
        .DEPTH (READY_DEPTH)
    ) ready_fifo_i (
        .clk       (clk_noc),
        .rst_n     (rst_noc_n),
        .flush     (flush),
        .push_valid(direct || read_in_flight),
        .push_ready(unused_ready_push_ready),
        .push_data (ready_push_data),
        .pop_valid (ready_valid),
        .pop_ready (step[c] && next_chunk[c].last),
        .pop_data  (ready_head),
        .count     (ready_count)
    );

    assign walk_entry[c] = ready_head.entry;
    assign walk_req = ready_head.req;

    // The class of the walk is this queue's own
    logic unused_walk_class;
    assign unused_walk_class = walk_req.tclass;

    // Burst walk of the request at the head
    burst_walk_t walk_q;
    burst_walk_t walk;

    assign walk = walk_active_q[c] ? walk_q : burst_walk_init(
        walk_req.ax.addr, walk_req.ax.len, walk_req.ax.size, walk_req.ax.burst
    );
    assign next_chunk[c] = chunk_of(walk);

    always_comb begin
      queue_push[c] = '0;
      queue_push[c].slot = alloc_slot;
      queue_push[c].entry = ready_head.entry;
      queue_push[c].last = next_chunk[c].last;
      queue_push[c].decode_err = walk_req.decode_err;
      queue_push[c].dst = walk_req.dst;
      queue_push[c].ax = walk_req.ax;
      queue_push[c].ax.addr = next_chunk[c].addr;
      queue_push[c].ax.len = next_chunk[c].len;
      queue_push[c].ax.burst = next_chunk[c].burst;
      queue_push[c].data_flits = next_chunk[c].data_flits;
    end

    // Chunk queue toward injection. Its head is registered, because the injector leaves the
    // chunk outputs too little time for the read multiplexer and its select fanout.
    logic queue_push_ready;
    logic [QUEUE_COUNT_W-1:0] queue_count;

    wp_fifo_head #(
        .data_t(rd_chunk_t),
        .DEPTH (QUEUE_DEPTH)
    ) queue_i (
        .clk       (clk_noc),
        .rst_n     (rst_noc_n),
        .flush     (flush),
        .push_valid(step[c]),
        .push_ready(queue_push_ready),
        .push_data (queue_push[c]),
        .pop_valid (chunk_valid[c]),
        .pop_ready (chunk_ready[c]),
        .pop_data  (chunk[c]),
        .count     (queue_count)
    );

    // Start a read only once the queue has emptied. A held class then keeps slots for one read
    // at most, and the other class can always gather the 32 slots of its largest read.
    assign want[c] = ready_valid && !halt && queue_push_ready &&
        (walk_active_q[c] || (queue_count == '0));

    // Advance the walk
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        walk_active_q[c] <= 1'b0;
      end else if (flush) begin
        walk_active_q[c] <= 1'b0;
      end else if (step[c]) begin
        walk_active_q[c] <= !next_chunk[c].last;
      end
    end

    always_ff @(posedge clk_noc) begin
      if (step[c]) begin
        walk_q <= next_chunk[c].next;
        prev_slot_q[c] <= alloc_slot;
      end
    end
  end

  // One RAM read per cycle, alternating between the classes when both wait
  logic prefer_bulk_read_q;

  assign read_grant[CLASS_BULK] = read_want[CLASS_BULK] &&
      (!read_want[CLASS_LATENCY] || prefer_bulk_read_q);
  assign read_grant[CLASS_LATENCY] = read_want[CLASS_LATENCY] && !read_grant[CLASS_BULK];
  assign req_read = |read_grant;
  assign req_read_entry = pending_head[read_grant[CLASS_BULK]];

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      read_valid_q <= 1'b0;
      read_class_q <= CLASS_LATENCY;
      prefer_bulk_read_q <= 1'b0;
    end else begin
      read_valid_q <= req_read;
      if (req_read) begin
        read_class_q <= read_grant[CLASS_BULK] ? CLASS_BULK : CLASS_LATENCY;
        prefer_bulk_read_q <= read_grant[CLASS_LATENCY];
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (req_read) begin
      read_entry_q <= req_read_entry;
    end
  end

  // One slot per cycle, alternating between the classes when both walk
  logic prefer_bulk_q;
  logic pick_bulk;

  assign pick_bulk = want[CLASS_BULK] && (!want[CLASS_LATENCY] || prefer_bulk_q);
  assign step[CLASS_BULK] = alloc_ready && pick_bulk;
  assign step[CLASS_LATENCY] = alloc_ready && want[CLASS_LATENCY] && !pick_bulk;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      prefer_bulk_q <= 1'b0;
    end else if (step != '0) begin
      prefer_bulk_q <= step[CLASS_LATENCY];
    end
  end

  // Slot allocation
  traffic_class_e alloc_class;

  assign alloc_class = pick_bulk ? CLASS_BULK : CLASS_LATENCY;
  assign alloc_valid = step != '0;
  assign alloc_desc = '{
          plan: next_chunk[alloc_class].plan,
          last: next_chunk[alloc_class].last,
          next: '0
      };
  assign alloc_first = !walk_active_q[alloc_class];
  assign alloc_owner = walk_entry[alloc_class];
  assign link_valid = alloc_valid && walk_active_q[alloc_class];
  assign link_slot = prev_slot_q[alloc_class];

  assign alloc_first_valid = alloc_valid && !walk_active_q[alloc_class];
  assign alloc_first_entry = walk_entry[alloc_class];

endmodule
