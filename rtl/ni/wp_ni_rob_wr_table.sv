// Write table with ID linking and B merge

module wp_ni_rob_wr_table
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
#(
    parameter node_table_t NODE_TABLE = default_node_table(2, 2, 1'b0)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic flush,
    input logic halt,
    input logic fw_mark,
    input logic [TIME_W-1:0] time_now,
    input logic [3:0] class_threshold,

    // AW channel
    input  logic                aw_valid,
    input  wp_axi_pkg::ini_ax_t aw,
    output logic                aw_ready,

    // Decode errors
    output logic       err_valid,
    output err_event_t err_event,
    input  logic       err_ready,

    // Accepted requests toward the write buffer
    output logic    req_valid,
    output req_t    req,
    output wr_idx_t req_entry,
    input  logic    req_ready,

    // Injection events
    input logic          offer_valid,
    input wr_idx_t       offer_entry,
    input logic          drop_valid,
    input wr_idx_t       drop_entry,
    input logic    [1:0] drop_resp,
    input logic          fail_valid,
    input wr_idx_t       fail_entry,

    // Chunk responses
    input logic          rsp_valid,
    input wr_idx_t       rsp_entry,
    input logic    [1:0] rsp_resp,

    // B channel
    output logic                                 b_valid,
    output wp_axi_pkg::ini_b_t                   b,
    input  logic                                 b_ready,
    input  logic               [NUM_CLASSES-1:0] stat_ready,
    output traffic_class_e                       b_class,
    output logic               [     TIME_W-1:0] b_time,

    output logic [WR_ENTRIES-1:0] fw_failed,
    output logic drain_busy
);

  typedef struct packed {
    wp_axi_pkg::ini_ax_t ax;
    logic [TIME_W-1:0]   time_stamp;
  } aw_entry_t;

  // Entry state
  logic [WR_ENTRIES-1:0] valid_q;
  logic [WR_ENTRIES-1:0] orphan_q;
  logic [WR_ENTRIES-1:0] tail_q;
  logic [WR_ENTRIES-1:0] wait_q;
  logic [WR_ENTRIES-1:0] succ_valid_q;
  logic [WR_ENTRIES-1:0] fw_failed_q;
  logic [WR_ENTRIES-1:0] b_sent_q;
  logic [CHUNKS_W-1:0] chunks_left_q[WR_ENTRIES];
  logic [CHUNKS_W-1:0] in_flight_q[WR_ENTRIES];
  logic [CHUNKS_W-1:0] drain_q[WR_ENTRIES];
  rank_t rank_q[WR_ENTRIES];
  logic [INI_ID_W-1:0] id_q[WR_ENTRIES];
  traffic_class_e class_q[WR_ENTRIES];
  logic [TIME_W-1:0] time_q[WR_ENTRIES];
  wr_idx_t succ_q[WR_ENTRIES];

  // AW queue ahead of acceptance
  logic aw_pop_valid;
  logic [1:0] unused_count;
  logic aw_pop;
  aw_entry_t aw_head;
  aw_entry_t aw_push_data;

  assign aw_push_data = '{ax: aw, time_stamp: time_now};

  wp_fifo_head #(
      .data_t(aw_entry_t),
      .DEPTH (2)
  ) aw_fifo_i (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (flush),
      .push_valid(aw_valid),
      .push_ready(aw_ready),
      .push_data (aw_push_data),
      .pop_valid (aw_pop_valid),
      .pop_ready (aw_pop),
      .pop_data  (aw_head),
      .count     (unused_count)
  );

  // Decode and class
  decode_t decode;
  traffic_class_e head_class;

  wp_ni_init_decode #(
      .NODE_TABLE(NODE_TABLE)
  ) decode_i (
      .addr  (aw_head.ax.addr),
      .decode(decode)
  );

  assign head_class = (aw_head.ax.qos >= class_threshold) ? CLASS_LATENCY : CLASS_BULK;

  // Find the youngest live entry of the ID and a free entry
  logic [WR_ENTRIES-1:0] id_match;
  logic [WR_ENTRIES-1:0] class_clash;
  logic [WR_ENTRIES-1:0] entry_free;
  logic [6:0] free_find;
  logic [5:0] pred_find;
  wr_idx_t new_entry;
  wr_idx_t pred_entry;
  logic pred_found;
  logic pred_finishing;
  logic accept;
  logic b_done;

  always_comb begin
    for (int e = 0; e < WR_ENTRIES; e++) begin
      id_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == aw_head.ax.id);
      class_clash[e] = id_match[e] && (class_q[e] != head_class);
    end
  end

  // Invert at the table width before widening. Inside the size cast the inversion would
  // act on 64 bits and report the upper 32 bits as free, which reuses entry 0 when full.
  assign entry_free = ~valid_q;
  assign free_find = first_set(64'(entry_free));
  assign new_entry = free_find[WR_IDX_W-1:0];
  assign pred_found = |id_match;
  assign pred_find = onehot_index(64'(id_match));
  assign pred_entry = pred_find[WR_IDX_W-1:0];
  assign pred_finishing = b_done && (b.id == aw_head.ax.id);

  assign accept = aw_pop_valid && !halt && free_find[6] && !(|class_clash) && req_ready &&
      (decode.hit || err_ready);
  assign aw_pop = accept;

  always_comb begin
    req = '0;
    req.ax = aw_head.ax;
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
    err_event.kind = ERR_DECODE_WRITE;
    err_event.addr = aw_head.ax.addr;
    err_event.axi_id = aw_head.ax.id;
  end
  assign err_valid = accept && !decode.hit;

  // B selection
  logic [WR_ENTRIES-1:0] b_eligible;
  logic [WR_ENTRIES-1:0] b_grant;
  logic [5:0] b_find;
  wr_idx_t b_pick;
  logic b_load;
  logic b_valid_q;
  wr_idx_t b_entry_q;
  wp_axi_pkg::ini_b_t b_q;
  traffic_class_e b_class_q;
  logic [TIME_W-1:0] b_time_q;

  always_comb begin
    for (int e = 0; e < WR_ENTRIES; e++) begin
      b_eligible[e] = valid_q[e] && !orphan_q[e] && !wait_q[e] && !b_sent_q[e] &&
          (chunks_left_q[e] == '0);
    end
  end

  wp_rr_arbiter #(
      .NUM_REQ(WR_ENTRIES)
  ) b_arbiter_i (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (b_eligible),
      .advance(b_load),
      .grant  (b_grant)
  );

  assign b_find = onehot_index(64'(b_grant));
  assign b_pick = b_find[WR_IDX_W-1:0];
  assign b_done = b_valid_q && b_ready;
  assign b_load = (|b_eligible) && (!b_valid_q || b_ready) && !halt && !flush &&
      stat_ready[class_q[b_pick]];

  assign b_valid = b_valid_q;
  assign b = b_q;
  assign b_class = b_class_q;
  assign b_time = b_time_q;

  // B register
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      b_valid_q <= 1'b0;
    end else if (flush) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (b_ready) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (b_load) begin
      b_entry_q <= b_pick;
      b_q <= '{id: id_q[b_pick], resp: rank_resp(rank_q[b_pick])};
      b_class_q <= class_q[b_pick];
      b_time_q <= time_q[b_pick];
    end
  end

  // Update entry flags
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      valid_q <= '0;
      orphan_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
      succ_valid_q <= '0;
      fw_failed_q <= '0;
      b_sent_q <= '0;
    end else if (flush) begin
      orphan_q <= orphan_q | valid_q;
      tail_q <= '0;
      wait_q <= '0;
      succ_valid_q <= '0;
    end else begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        if (valid_q[e] && orphan_q[e] && chunks_left_q[e] == '0) begin
          valid_q[e]  <= 1'b0;
          orphan_q[e] <= 1'b0;
        end
      end
      if (b_done) begin
        valid_q[b_entry_q] <= 1'b0;
        tail_q[b_entry_q]  <= 1'b0;
        if (succ_valid_q[b_entry_q]) begin
          wait_q[succ_q[b_entry_q]] <= 1'b0;
        end
      end
      if (accept) begin
        valid_q[new_entry] <= 1'b1;
        orphan_q[new_entry] <= 1'b0;
        tail_q[new_entry] <= 1'b1;
        wait_q[new_entry] <= pred_found && !(pred_finishing && b_entry_q == pred_entry);
        succ_valid_q[new_entry] <= 1'b0;
        fw_failed_q[new_entry] <= 1'b0;
        b_sent_q[new_entry] <= 1'b0;
        if (pred_found) begin
          tail_q[pred_entry] <= 1'b0;
          succ_valid_q[pred_entry] <= 1'b1;
        end
      end
      if (fail_valid) begin
        fw_failed_q[fail_entry] <= 1'b1;
      end
      if (b_load) begin
        b_sent_q[b_pick] <= 1'b1;
      end
    end
  end

  // Chunk counters and merged response
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        chunks_left_q[e] <= '0;
        in_flight_q[e] <= '0;
        drain_q[e] <= '0;
        rank_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        logic rsp_hit;
        logic drop_hit;
        logic offer_hit;
        logic [CHUNKS_W-1:0] in_flight_next;
        logic [CHUNKS_W-1:0] chunks_after_rsp;
        logic [CHUNKS_W-1:0] chunks_after_drop;
        rsp_hit = rsp_valid && (rsp_entry == wr_idx_t'(e)) && valid_q[e];
        drop_hit = drop_valid && (drop_entry == wr_idx_t'(e)) && !flush;
        offer_hit = offer_valid && (offer_entry == wr_idx_t'(e));
        in_flight_next = in_flight_q[e] + CHUNKS_W'(offer_hit) - CHUNKS_W'(rsp_hit);
        in_flight_q[e] <= in_flight_next;
        if (fw_mark) begin
          drain_q[e] <= in_flight_next;
        end else if (rsp_hit && drain_q[e] != '0) begin
          drain_q[e] <= drain_q[e] - 1'b1;
        end
        if (accept && new_entry == wr_idx_t'(e)) begin
          chunks_left_q[e] <= burst_chunks(
              aw_head.ax.addr[PAGE_SHIFT-1:0], aw_head.ax.len, aw_head.ax.size, aw_head.ax.burst
          );
          in_flight_q[e] <= '0;
          rank_q[e] <= '0;
        end else begin
          // Form both counts ahead, because a drop arrives with the late node grant and may
          // only select between them
          chunks_after_rsp = chunks_left_q[e] - CHUNKS_W'(rsp_hit);
          chunks_after_drop = chunks_left_q[e] - CHUNKS_W'(rsp_hit) - 1'b1;
          if (flush) begin
            chunks_left_q[e] <= in_flight_next;
          end else if (drop_hit) begin
            chunks_left_q[e] <= chunks_after_drop;
          end else begin
            chunks_left_q[e] <= chunks_after_rsp;
          end
          if (rsp_hit) begin
            rank_q[e] <= rank_max(rank_q[e], resp_rank(rsp_resp));
          end
          if (drop_hit) begin
            rank_q[e] <= rank_max(rsp_hit ? rank_max(rank_q[e], resp_rank(rsp_resp)) : rank_q[e],
                                  resp_rank(drop_resp));
          end
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_noc) begin
    if (accept) begin
      id_q[new_entry] <= aw_head.ax.id;
      class_q[new_entry] <= head_class;
      time_q[new_entry] <= aw_head.time_stamp;
      if (pred_found) begin
        succ_q[pred_entry] <= new_entry;
      end
    end
  end

  assign fw_failed = fw_failed_q;

  logic unused_find_bits;
  assign unused_find_bits = free_find[5] ^ pred_find[5] ^ b_find[5];

  always_comb begin
    drain_busy = 1'b0;
    for (int e = 0; e < WR_ENTRIES; e++) begin
      drain_busy = drain_busy || (drain_q[e] != '0);
    end
  end

endmodule
