// Read table with ID linking

module wp_ni_rob_rd_table
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
#(
    parameter node_table_t NODE_TABLE = default_node_table(2, 2, 1'b0)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic flush,
    input logic halt,
    input logic [TIME_W-1:0] time_now,
    input logic [3:0] class_threshold,

    // AR channel
    input  logic                ar_valid,
    input  wp_axi_pkg::ini_ax_t ar,
    output logic                ar_ready,

    // Decode errors
    output logic       err_valid,
    output err_event_t err_event,
    input  logic       err_ready,

    // Accepted requests toward the chunker
    output logic    req_valid,
    output req_t    req,
    output rd_idx_t req_entry,
    input  logic    req_ready,

    // Chunker and slot events
    input logic                      alloc_first_valid,
    input rd_idx_t                   alloc_first_entry,
    input slot_t                     alloc_first_slot,
    input logic    [NUM_CLASSES-1:0] sent_valid,
    input rd_idx_t [NUM_CLASSES-1:0] sent_entry,
    input logic    [            2:0] first_filled_valid,
    input rd_idx_t [            2:0] first_filled_entry,

    // R path
    output logic                          pick_valid,
    output rd_idx_t                       pick_entry,
    output slot_t                         pick_slot,
    output logic           [INI_ID_W-1:0] pick_id,
    output traffic_class_e                pick_class,
    output logic           [  TIME_W-1:0] pick_time,
    input  logic                          pick_take,
    input  logic                          finish_valid,
    input  rd_idx_t                       finish_entry,

    // Firewall log flags
    output logic    [RD_ENTRIES-1:0] fw_logged,
    input  logic    [           1:0] fw_log_set_valid,
    input  rd_idx_t [           1:0] fw_log_set_entry
);

  typedef struct packed {
    wp_axi_pkg::ini_ax_t ax;
    logic [TIME_W-1:0]   time_stamp;
  } ar_entry_t;

  // Entry state
  logic [RD_ENTRIES-1:0] valid_q;
  logic [RD_ENTRIES-1:0] tail_q;
  logic [RD_ENTRIES-1:0] wait_q;
  logic [RD_ENTRIES-1:0] succ_valid_q;
  logic [RD_ENTRIES-1:0] sent_q;
  logic [RD_ENTRIES-1:0] first_filled_q;
  logic [RD_ENTRIES-1:0] active_q;
  logic [RD_ENTRIES-1:0] fw_logged_q;
  logic [RD_ENTRIES-1:0] valid_next;
  logic [RD_ENTRIES-1:0] tail_next;
  logic [RD_ENTRIES-1:0] wait_next;
  logic [RD_ENTRIES-1:0] succ_valid_next;
  logic [RD_ENTRIES-1:0] sent_next;
  logic [RD_ENTRIES-1:0] first_filled_next;
  logic [RD_ENTRIES-1:0] active_next;
  logic [RD_ENTRIES-1:0] fw_logged_next;
  logic [RD_ENTRIES-1:0] eligible_next;
  logic pick_valid_q;
  logic [INI_ID_W-1:0] id_q[RD_ENTRIES];
  traffic_class_e class_q[RD_ENTRIES];
  logic [TIME_W-1:0] time_q[RD_ENTRIES];
  slot_t head_slot_q[RD_ENTRIES];
  rd_idx_t succ_q[RD_ENTRIES];

  // AR queue ahead of acceptance
  logic ar_pop_valid;
  logic [1:0] unused_count;
  logic ar_pop;
  ar_entry_t ar_head;
  ar_entry_t ar_push_data;

  assign ar_push_data = '{ax: ar, time_stamp: time_now};

  wp_fifo_head #(
      .data_t(ar_entry_t),
      .DEPTH (2)
  ) ar_fifo_i (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (flush),
      .push_valid(ar_valid),
      .push_ready(ar_ready),
      .push_data (ar_push_data),
      .pop_valid (ar_pop_valid),
      .pop_ready (ar_pop),
      .pop_data  (ar_head),
      .count     (unused_count)
  );

  // Decode and class
  decode_t decode;
  traffic_class_e head_class;

  wp_ni_init_decode #(
      .NODE_TABLE(NODE_TABLE)
  ) decode_i (
      .addr  (ar_head.ax.addr),
      .decode(decode)
  );

  assign head_class = (ar_head.ax.qos >= class_threshold) ? CLASS_LATENCY : CLASS_BULK;

  // Find the youngest live entry of the ID and a free entry
  logic [RD_ENTRIES-1:0] id_match;
  logic [RD_ENTRIES-1:0] class_clash;
  logic [RD_ENTRIES-1:0] entry_free;
  logic [6:0] free_find;
  rd_idx_t new_entry;
  rd_idx_t pred_entry;
  logic pred_found;
  logic pred_finishing;
  logic accept;

  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      id_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == ar_head.ax.id);
      class_clash[e] = id_match[e] && (class_q[e] != head_class);
    end
  end

  // Invert at the table width before widening, as the write table does, so the
  // search stays right for a table of fewer than 64 entries
  assign entry_free = ~valid_q;
  assign free_find = first_set(64'(entry_free));
  assign new_entry = free_find[RD_IDX_W-1:0];
  assign pred_found = |id_match;
  assign pred_entry = onehot_index(64'(id_match));
  assign pred_finishing = finish_valid && (finish_entry == pred_entry);

  assign accept = ar_pop_valid && !halt && free_find[6] && !(|class_clash) && req_ready &&
      (decode.hit || err_ready);
  assign ar_pop = accept;

  // Accepted request, with AxQOS bit 3 carrying the class
  always_comb begin
    req = '0;
    req.ax = ar_head.ax;
    req.ax.qos[3] = (head_class == CLASS_LATENCY);
    req.tclass = head_class;
    req.decode_err = !decode.hit;
    req.dst = decode.node;
  end
  assign req_valid = accept;
  assign req_entry = new_entry;

  always_comb begin
    err_event = '0;
    err_event.valid = 1'b1;
    err_event.kind = ERR_DECODE_READ;
    err_event.addr = ar_head.ax.addr;
    err_event.axi_id = ar_head.ax.id;
  end
  assign err_valid = accept && !decode.hit;

  // Pick the next entry for the R channel
  logic [RD_ENTRIES-1:0] eligible;
  logic [RD_ENTRIES-1:0] pick_grant;

  // A read starts on R only after all of its chunks have left injection, so that a chunk
  // held by the regulator never stops R in the middle of a read
  assign eligible = valid_q & sent_q & first_filled_q & ~wait_q & ~active_q;

  wp_rr_arbiter #(
      .NUM_REQ(RD_ENTRIES)
  ) pick_arbiter_i (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (eligible),
      .advance(pick_take),
      .grant  (pick_grant)
  );

  assign pick_valid = pick_valid_q;
  assign pick_entry = onehot_index(64'(pick_grant));
  assign pick_slot = head_slot_q[pick_entry];
  assign pick_id = id_q[pick_entry];
  assign pick_class = class_q[pick_entry];
  assign pick_time = time_q[pick_entry];

  assign fw_logged = fw_logged_q;

  // Next entry flags
  always_comb begin
    valid_next = valid_q;
    tail_next = tail_q;
    wait_next = wait_q;
    succ_valid_next = succ_valid_q;
    sent_next = sent_q;
    first_filled_next = first_filled_q;
    active_next = active_q;
    fw_logged_next = fw_logged_q;
    if (flush) begin
      valid_next = '0;
      tail_next = '0;
      wait_next = '0;
      succ_valid_next = '0;
      active_next = '0;
    end else begin
      if (finish_valid) begin
        valid_next[finish_entry]  = 1'b0;
        tail_next[finish_entry]   = 1'b0;
        active_next[finish_entry] = 1'b0;
        if (succ_valid_q[finish_entry]) begin
          wait_next[succ_q[finish_entry]] = 1'b0;
        end
      end
      if (accept) begin
        valid_next[new_entry] = 1'b1;
        tail_next[new_entry] = 1'b1;
        wait_next[new_entry] = pred_found && !pred_finishing;
        succ_valid_next[new_entry] = 1'b0;
        sent_next[new_entry] = 1'b0;
        first_filled_next[new_entry] = 1'b0;
        active_next[new_entry] = 1'b0;
        fw_logged_next[new_entry] = 1'b0;
        if (pred_found) begin
          tail_next[pred_entry] = 1'b0;
          succ_valid_next[pred_entry] = 1'b1;
        end
      end
      for (int i = 0; i < NUM_CLASSES; i++) begin
        if (sent_valid[i]) begin
          sent_next[sent_entry[i]] = 1'b1;
        end
      end
      for (int i = 0; i < 3; i++) begin
        if (first_filled_valid[i]) begin
          first_filled_next[first_filled_entry[i]] = 1'b1;
        end
      end
      if (pick_take) begin
        active_next[pick_entry] = 1'b1;
      end
      for (int i = 0; i < 2; i++) begin
        if (fw_log_set_valid[i]) begin
          fw_logged_next[fw_log_set_entry[i]] = 1'b1;
        end
      end
    end
  end

  // Keep pick_valid in its own register, because the OR over the table merged into the
  // arbiter's search left it 850 ps deep where the R path needs it early in the cycle
  assign eligible_next = valid_next & sent_next & first_filled_next & ~wait_next & ~active_next;

  // Update entry flags
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      valid_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
      succ_valid_q <= '0;
      sent_q <= '0;
      first_filled_q <= '0;
      active_q <= '0;
      fw_logged_q <= '0;
      pick_valid_q <= 1'b0;
    end else begin
      valid_q <= valid_next;
      tail_q <= tail_next;
      wait_q <= wait_next;
      succ_valid_q <= succ_valid_next;
      sent_q <= sent_next;
      first_filled_q <= first_filled_next;
      active_q <= active_next;
      fw_logged_q <= fw_logged_next;
      pick_valid_q <= |eligible_next;
    end
  end

  // Entry payload
  always_ff @(posedge clk_noc) begin
    if (accept) begin
      id_q[new_entry] <= ar_head.ax.id;
      class_q[new_entry] <= head_class;
      time_q[new_entry] <= ar_head.time_stamp;
      if (pred_found) begin
        succ_q[pred_entry] <= new_entry;
      end
    end
    if (alloc_first_valid) begin
      head_slot_q[alloc_first_entry] <= alloc_first_slot;
    end
  end

endmodule
