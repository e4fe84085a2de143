// Subordinate port fence

module wp_axi_port_fence #(
    parameter type         req_t        = wp_axi_pkg::tgt256_req_t,
    parameter type         rsp_t        = wp_axi_pkg::tgt256_rsp_t,
    parameter int unsigned ANSWER_DEPTH = 4,
    parameter int unsigned COUNT_W      = 12
) (
    input logic clk,
    input logic rst_n,

    // Fence request, synchronized to clk, and the fence state returned
    input  logic fence_request,
    output logic fence_active,

    // Side of the last unit on the path
    input  req_t mgr_req,
    output rsp_t mgr_rsp,

    // Subordinate port
    output req_t sub_req,
    input  rsp_t sub_rsp
);

  localparam int unsigned ID_W = $bits(mgr_req.ar.id);
  localparam int unsigned QUEUE_COUNT_W = $clog2(ANSWER_DEPTH + 1);

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [7:0] len;
  } read_answer_t;

  // Fence state
  logic active_q;
  logic fenced;
  logic drained;

  // Address channels
  logic ar_shown_q;
  logic aw_shown_q;
  logic ar_pass;
  logic ar_drop;
  logic aw_pass;
  logic aw_drop;
  logic ar_fire;
  logic aw_fire;
  logic aw_commit;
  logic ar_drop_fire;
  logic aw_drop_fire;

  // W bursts in AW order
  logic signed [COUNT_W-1:0] aw_lead_q;
  logic aw_lead_positive;
  logic aw_lead_negative;
  logic w_open_q;
  logic w_open_drop_q;
  logic w_shown_q;
  logic w_zero_q;
  logic w_zero;
  logic w_pass;
  logic w_drop;
  logic w_start;
  logic w_fire;
  logic w_drop_fire;
  logic w_drop_last;
  logic [QUEUE_COUNT_W-1:0] drop_done_q;

  // Responses owed by the subordinate
  logic [COUNT_W-1:0] read_owed_q;
  logic [COUNT_W-1:0] write_owed_q;
  logic r_last_fire;
  logic b_fire;

  // Answer queues
  logic read_queue_ready;
  logic read_queue_valid;
  read_answer_t read_head;
  logic [QUEUE_COUNT_W-1:0] read_queue_count;
  logic [7:0] answer_beat_q;
  logic read_answer;
  logic read_answer_fire;
  logic read_answer_last;
  logic drop_queue_ready;
  logic drop_queue_valid;
  logic [ID_W-1:0] drop_head;
  logic [QUEUE_COUNT_W-1:0] drop_queue_count;
  logic write_answer;
  logic write_answer_fire;

  // Pass through while not fenced. A fence request drops new requests at once, and the fence
  // stays until every answer and dropped burst is done.
  assign fenced = fence_request || active_q;
  assign drained = (read_queue_count == '0) && (drop_queue_count == '0) && !w_open_q &&
      !ar_shown_q && !aw_shown_q && (aw_lead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= fence_request || (active_q && !drained);
    end
  end

  assign fence_active = active_q;

  // Read addresses: keep a presented AR, drop the others while fenced
  assign ar_pass = !fenced || ar_shown_q;
  assign ar_drop = fence_request && !ar_shown_q && read_queue_ready;
  assign ar_fire = sub_req.ar_valid && sub_rsp.ar_ready;
  assign ar_drop_fire = mgr_req.ar_valid && ar_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_shown_q <= 1'b0;
    end else begin
      ar_shown_q <= sub_req.ar_valid && !sub_rsp.ar_ready;
    end
  end

  // Write addresses: also present an AW whose W beats have started at the port
  assign aw_lead_positive = (aw_lead_q > 0);
  assign aw_lead_negative = (aw_lead_q < 0);
  assign aw_pass = !fenced || aw_shown_q || aw_lead_negative;
  assign aw_drop = fence_request && !aw_pass && drop_queue_ready;
  assign aw_fire = sub_req.aw_valid && sub_rsp.aw_ready;
  assign aw_commit = sub_req.aw_valid && !aw_shown_q;
  assign aw_drop_fire = mgr_req.aw_valid && aw_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_shown_q <= 1'b0;
    end else begin
      aw_shown_q <= sub_req.aw_valid && !sub_rsp.aw_ready;
    end
  end

  // Pick the burst of the W beat at the head. An open burst keeps its choice. A new burst goes
  // to the port for an issued AW, is dropped for a dropped AW, and otherwise goes ahead of its AW
  // only while not fenced.
  always_comb begin
    if (w_open_q) begin
      w_pass = !w_open_drop_q;
      w_drop = w_open_drop_q;
    end else begin
      w_pass = !fenced || aw_lead_positive;
      w_drop = fenced && !aw_lead_positive && (drop_queue_count != drop_done_q);
    end
  end

  assign w_start = !w_open_q && ((w_pass && sub_req.w_valid) || w_drop_fire);
  assign w_fire = sub_req.w_valid && sub_rsp.w_ready;
  assign w_drop_fire = mgr_req.w_valid && w_drop;
  assign w_drop_last = w_drop_fire && mgr_req.w.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_open_q <= 1'b0;
      w_open_drop_q <= 1'b0;
      aw_lead_q <= '0;
    end else begin
      w_open_q <= (w_open_q || w_start) && !((w_fire || w_drop_fire) && mgr_req.w.last);
      if (w_start) begin
        w_open_drop_q <= w_drop;
      end
      aw_lead_q <= aw_lead_q + COUNT_W'(aw_commit) - COUNT_W'(w_start && w_pass);
    end
  end

  // Zero the strobes of every beat first presented while fenced. The beat presented when the
  // fence arrives keeps its strobes, because its payload must stay stable until accepted.
  assign w_zero = w_shown_q ? w_zero_q : fenced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_shown_q <= 1'b0;
      w_zero_q  <= 1'b0;
    end else begin
      w_shown_q <= sub_req.w_valid && !sub_rsp.w_ready;
      w_zero_q  <= w_zero;
    end
  end

  // Count responses still owed by the subordinate
  assign r_last_fire = sub_rsp.r_valid && sub_req.r_ready && sub_rsp.r.last;
  assign b_fire = sub_rsp.b_valid && sub_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_owed_q  <= '0;
      write_owed_q <= '0;
    end else begin
      read_owed_q  <= read_owed_q + COUNT_W'(ar_fire) - COUNT_W'(r_last_fire);
      write_owed_q <= write_owed_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
    end
  end

  // Queue dropped reads for their answers
  wp_fifo #(
      .data_t(read_answer_t),
      .DEPTH (ANSWER_DEPTH)
  ) u_read_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(ar_drop_fire),
      .push_ready(read_queue_ready),
      .push_data (read_answer_t'{id: mgr_req.ar.id, len: mgr_req.ar.len}),
      .pop_valid (read_queue_valid),
      .pop_ready (read_answer_fire && read_answer_last),
      .pop_data  (read_head),
      .count     (read_queue_count)
  );

  // Queue dropped writes until their W bursts are dropped and answered
  wp_fifo #(
      .data_t(logic [ID_W-1:0]),
      .DEPTH (ANSWER_DEPTH)
  ) u_drop_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_drop_fire),
      .push_ready(drop_queue_ready),
      .push_data (mgr_req.aw.id),
      .pop_valid (drop_queue_valid),
      .pop_ready (write_answer_fire),
      .pop_data  (drop_head),
      .count     (drop_queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_done_q <= '0;
    end else begin
      drop_done_q <= drop_done_q + QUEUE_COUNT_W'(w_drop_last) - QUEUE_COUNT_W'(write_answer_fire);
    end
  end

  // Answer only after every request issued at the port has had its response. Issued requests
  // are older than every dropped one, so each ID sees its responses in order.
  assign read_answer = read_queue_valid && (read_owed_q == '0) && !ar_shown_q;
  assign read_answer_last = (answer_beat_q == read_head.len);
  assign read_answer_fire = read_answer && mgr_req.r_ready;
  assign write_answer = drop_queue_valid && (drop_done_q != '0) && (write_owed_q == '0) &&
      !aw_shown_q;
  assign write_answer_fire = write_answer && mgr_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_beat_q <= '0;
    end else if (read_answer_fire) begin
      answer_beat_q <= read_answer_last ? '0 : answer_beat_q + 1'b1;
    end
  end

  // Subordinate side
  always_comb begin
    sub_req = mgr_req;
    sub_req.ar_valid = mgr_req.ar_valid && ar_pass;
    sub_req.aw_valid = mgr_req.aw_valid && aw_pass;
    sub_req.w_valid = mgr_req.w_valid && w_pass;
    if (w_zero) begin
      sub_req.w.strb = '0;
    end
    sub_req.r_ready = mgr_req.r_ready && !read_answer;
    sub_req.b_ready = mgr_req.b_ready && !write_answer;
  end

  // Manager side
  always_comb begin
    mgr_rsp = sub_rsp;
    mgr_rsp.ar_ready = ar_pass ? sub_rsp.ar_ready : ar_drop;
    mgr_rsp.aw_ready = aw_pass ? sub_rsp.aw_ready : aw_drop;
    mgr_rsp.w_ready = w_pass ? sub_rsp.w_ready : w_drop;
    if (read_answer) begin
      mgr_rsp.r_valid = 1'b1;
      mgr_rsp.r = '0;
      mgr_rsp.r.id = read_head.id;
      mgr_rsp.r.resp = wp_axi_pkg::RESP_SLVERR;
      mgr_rsp.r.last = read_answer_last;
    end
    if (write_answer) begin
      mgr_rsp.b_valid = 1'b1;
      mgr_rsp.b.id = drop_head;
      mgr_rsp.b.resp = wp_axi_pkg::RESP_SLVERR;
    end
  end

endmodule
