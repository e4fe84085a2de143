// Target network interface checker

module wp_ni_targ_checker
  import wp_pkg::*;
  import wp_axi_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned RD_ENTRIES = 16,
    parameter int unsigned WR_ENTRIES = 16,
    parameter int unsigned BUFFERS = 8,
    parameter int unsigned RD_RESERVE = 4,
    parameter int unsigned WR_RESERVE = 4,
    parameter int unsigned BUF_RESERVE = 1,
    parameter bit HAS_CDC = 1'b1,
    localparam int unsigned RD_COUNT_W = $clog2(RD_ENTRIES + 1),
    localparam int unsigned WR_COUNT_W = $clog2(WR_ENTRIES + 1),
    localparam int unsigned BCOUNT_W = $clog2(BUFFERS + 1)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_rst_sync_n,
    input tgt256_req_t ni_tile_axi_req,
    input tgt256_rsp_t tile_ni_axi_rsp,
    input handshake_t node_ni_count_port,
    input logic [NUM_CLASSES-1:0] node_ni_req_valid,
    input flit_t [NUM_CLASSES-1:0] node_ni_req_flit,
    input logic [NUM_CLASSES-1:0] ni_node_req_ready,
    input logic [NUM_CLASSES-1:0] ni_node_rsp_valid,
    input flit_t [NUM_CLASSES-1:0] ni_node_rsp_flit,
    input logic [NUM_CLASSES-1:0] node_ni_rsp_ready,
    input logic job_push,
    input logic [7:0] job_len,
    input logic [RD_COUNT_W-1:0] rd_busy_count,
    input logic [RD_COUNT_W-1:0] rd_bulk_count,
    input logic [WR_COUNT_W-1:0] wr_busy_count,
    input logic [WR_COUNT_W-1:0] wr_bulk_count,
    input logic [BCOUNT_W-1:0] buf_busy_count,
    input tgt_cfg_t regs_ni_cfg,
    input logic regs_ni_fence_clear,
    input logic ni_regs_fenced,
    input logic rd_alloc_valid,
    input logic rd_alloc_bulk,
    input ent_info_t rd_alloc_info,
    input logic wr_alloc_valid,
    input logic wr_alloc_bulk,
    input ent_info_t wr_alloc_info,
    input logic [NUM_CLASSES-1:0] ans_push,
    input rsp_info_t [NUM_CLASSES-1:0] ans_info,
    input logic [NUM_CLASSES-1:0] slot_release_now,
    input logic [NUM_CLASSES-1:0] buf_read_request,
    input logic [NUM_CLASSES-1:0] buf_read_grant,
    input logic [NUM_CLASSES-1:0] rsp_fetch_valid,
    input logic [NUM_CLASSES-1:0] rsp_queue_ready
);

  localparam int unsigned JOBS = 8;

  logic live;
  assign live = rst_noc_n && tile_rst_sync_n;

  // Buffer read port and response queues
  assert_read_grant :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      $onehot0(buf_read_grant) && (buf_read_grant & ~buf_read_request) == '0);
  assert_rsp_queue_room :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (rsp_fetch_valid & ~rsp_queue_ready) == '0);

  // Manager channels hold until accepted
  property hold_ax(logic valid, logic ready, tgt_ax_t payload);
    @(posedge clk_noc) disable iff (!live) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert_ar_hold :
  assert property (hold_ax(ni_tile_axi_req.ar_valid, tile_ni_axi_rsp.ar_ready, ni_tile_axi_req.ar));
  assert_aw_hold :
  assert property (hold_ax(ni_tile_axi_req.aw_valid, tile_ni_axi_rsp.aw_ready, ni_tile_axi_req.aw));
  assert_w_hold :
  assert property (@(posedge clk_noc) disable iff (!live)
      ni_tile_axi_req.w_valid && !tile_ni_axi_rsp.w_ready |=>
      ni_tile_axi_req.w_valid && $stable(
      ni_tile_axi_req.w
  ));

  // Subordinate channels hold until accepted
  if (HAS_CDC) begin : g_hold
    assert_r_hold :
    assert property (@(posedge clk_noc) disable iff (!live)
        tile_ni_axi_rsp.r_valid && !ni_tile_axi_req.r_ready |=>
        tile_ni_axi_rsp.r_valid && $stable(
        tile_ni_axi_rsp.r
    ));
    assert_b_hold :
    assert property (@(posedge clk_noc) disable iff (!live)
        tile_ni_axi_rsp.b_valid && !ni_tile_axi_req.b_ready |=>
        tile_ni_axi_rsp.b_valid && $stable(
        tile_ni_axi_rsp.b
    ));
  end else begin : g_hold_late
    // Check each hold two cycles late and excuse one that a tile reset following it breaks.
    // Without clock crossing the tile drops its valids at once and the interface sees that
    // reset two cycles later.
    localparam int unsigned TILE_RESET_LAG = 2;

    assert_r_hold :
    assert property (@(posedge clk_noc) disable iff (!live)
        $past(live && tile_ni_axi_rsp.r_valid && !ni_tile_axi_req.r_ready, TILE_RESET_LAG + 1) |->
        $past(tile_ni_axi_rsp.r_valid, TILE_RESET_LAG) &&
        $past(tile_ni_axi_rsp.r, TILE_RESET_LAG) == $past(tile_ni_axi_rsp.r, TILE_RESET_LAG + 1));
    assert_b_hold :
    assert property (@(posedge clk_noc) disable iff (!live)
        $past(live && tile_ni_axi_rsp.b_valid && !ni_tile_axi_req.b_ready, TILE_RESET_LAG + 1) |->
        $past(tile_ni_axi_rsp.b_valid, TILE_RESET_LAG) &&
        $past(tile_ni_axi_rsp.b, TILE_RESET_LAG) == $past(tile_ni_axi_rsp.b, TILE_RESET_LAG + 1));
  end

  // No valid toward the tile while it is in reset
  assert_no_valid_in_reset :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !tile_rst_sync_n |-> !ni_tile_axi_req.ar_valid && !ni_tile_axi_req.aw_valid &&
      !ni_tile_axi_req.w_valid);

  // Track burst lengths in AW order and count W beats
  logic [7:0] job_len_q[JOBS];
  logic [$clog2(JOBS)-1:0] job_head_q;
  logic [$clog2(JOBS)-1:0] job_tail_q;
  logic [$clog2(JOBS):0] job_count_q;
  logic [7:0] w_beat_q;
  logic w_fire;
  logic w_last_fire;

  assign w_fire = ni_tile_axi_req.w_valid && tile_ni_axi_rsp.w_ready;
  assign w_last_fire = w_fire && (w_beat_q == job_len_q[job_head_q]);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      job_head_q <= '0;
      job_tail_q <= '0;
      job_count_q <= '0;
      w_beat_q <= '0;
    end else if (!tile_rst_sync_n) begin
      job_head_q <= '0;
      job_tail_q <= '0;
      job_count_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (job_push) begin
        job_len_q[job_tail_q] <= job_len;
        job_tail_q <= job_tail_q + 1'b1;
      end
      if (w_last_fire) begin
        job_head_q <= job_head_q + 1'b1;
        w_beat_q   <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      job_count_q <= job_count_q + ($clog2(JOBS) + 1)'(job_push) - ($clog2(JOBS) + 1)'(w_last_fire);
    end
  end

  assert_w_has_burst :
  assert property (@(posedge clk_noc) disable iff (!live) w_fire |-> job_count_q != '0);
  assert_w_last :
  assert property (@(posedge clk_noc) disable iff (!live)
      w_fire |-> ni_tile_axi_req.w.last == (w_beat_q == job_len_q[job_head_q]));

  // Table and buffer occupancy, with the latency reserve kept from the bulk class
  assert_rd_count :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      rd_busy_count <= RD_COUNT_W'(RD_ENTRIES) &&
      rd_bulk_count <= RD_COUNT_W'(RD_ENTRIES - RD_RESERVE));
  assert_wr_count :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      wr_busy_count <= WR_COUNT_W'(WR_ENTRIES) &&
      wr_bulk_count <= WR_COUNT_W'(WR_ENTRIES - WR_RESERVE));
  assert_buf_count :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      buf_busy_count <= BCOUNT_W'(BUFFERS) && buf_busy_count <= rd_busy_count);

  // Response packets never outnumber request packets, and flits stay contiguous per stream
  logic [31:0] req_heads_q;
  logic [31:0] rsp_heads_q;
  logic [NUM_CLASSES-1:0] req_in_packet_q;
  logic [NUM_CLASSES-1:0] rsp_in_packet_q;
  logic [NUM_CLASSES-1:0] req_head_fire;
  logic [NUM_CLASSES-1:0] rsp_head_fire;
  logic [NUM_CLASSES-1:0] rsp_fire;
  logic [NUM_CLASSES-1:0] req_fire;

  always_comb begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      req_fire[tclass] = node_ni_req_valid[tclass] && ni_node_req_ready[tclass];
      rsp_fire[tclass] = ni_node_rsp_valid[tclass] && node_ni_rsp_ready[tclass];
      req_head_fire[tclass] = req_fire[tclass] && !req_in_packet_q[tclass];
      rsp_head_fire[tclass] = rsp_fire[tclass] && ni_node_rsp_flit[tclass].head;
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      req_heads_q <= '0;
      rsp_heads_q <= '0;
      req_in_packet_q <= '0;
      rsp_in_packet_q <= '0;
    end else begin
      req_heads_q <= req_heads_q + 32'($countones(req_head_fire));
      rsp_heads_q <= rsp_heads_q + 32'($countones(rsp_head_fire));
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        if (req_fire[tclass]) req_in_packet_q[tclass] <= !node_ni_req_flit[tclass].tail;
        if (rsp_fire[tclass]) rsp_in_packet_q[tclass] <= !ni_node_rsp_flit[tclass].tail;
      end
    end
  end

  assert_one_response_per_request :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) rsp_heads_q <= req_heads_q);

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_stream
    assert_rsp_contiguous :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        ni_node_rsp_valid[tclass] |-> ni_node_rsp_flit[tclass].head == !rsp_in_packet_q[tclass]);
    assert_rsp_vc :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        ni_node_rsp_valid[tclass] |->
        ni_node_rsp_flit[tclass].vc == vc_of(
        traffic_class_e'(tclass), MSG_RESPONSE
    ));
    assert_rsp_hold :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        ni_node_rsp_valid[tclass] && !node_ni_rsp_ready[tclass] |=>
        ni_node_rsp_valid[tclass] && $stable(
        ni_node_rsp_flit[tclass]
    ));
  end

  // Fence: only with a stall limit, and held until cleared
  assert_fence_needs_limit :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      $rose(ni_regs_fenced) |-> $past(regs_ni_cfg.stall_limit) != '0);
  assert_fence_held :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_regs_fenced && !regs_ni_fence_clear |=> ni_regs_fenced);
  assert_fence_cleared :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      regs_ni_fence_clear |=> !ni_regs_fenced);

  // Both counts stay at zero while the stall limit is 0
  logic limit_set;
  assign limit_set = regs_ni_cfg.stall_limit != '0;

  assert_fence_stall_zero :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !limit_set |=> wp_ni_targ.stall_count_q == '0);
  assert_fence_wait_zero :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !limit_set |=> wp_ni_targ.wait_count_q == '0);

  // Fence wait count: up for a held cycle, down for any other cycle with work at the port where
  // the counts look. The bound instance's ID chains are read by name, through the module name.
  logic subordinate_owed;
  logic subordinate_held;
  logic subordinate_held_q;
  logic subordinate_moved_q;

  assign subordinate_owed = node_ni_count_port.ar_valid || node_ni_count_port.aw_valid ||
      node_ni_count_port.w_valid || wp_ni_targ.rd_outstanding || wp_ni_targ.wr_outstanding;
  assign subordinate_held =
      (node_ni_count_port.ar_valid && !node_ni_count_port.ar_ready) ||
      (node_ni_count_port.aw_valid && !node_ni_count_port.aw_ready) ||
      (node_ni_count_port.w_valid && !node_ni_count_port.w_ready) ||
      (!node_ni_count_port.ar_valid && !node_ni_count_port.aw_valid &&
       !node_ni_count_port.w_valid && (wp_ni_targ.rd_outstanding || wp_ni_targ.wr_outstanding) &&
       !node_ni_count_port.r_valid && !node_ni_count_port.b_valid);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      subordinate_held_q  <= 1'b0;
      subordinate_moved_q <= 1'b0;
    end else begin
      subordinate_held_q  <= subordinate_held;
      subordinate_moved_q <= subordinate_owed && !subordinate_held;
    end
  end

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_fence_wait
    logic head_held;
    logic pause_expected_q;
    logic step_expected_q;
    logic drop_expected_q;
    logic [STALL_LIMIT_W-1:0] count_before_q;

    assign head_held = live && wp_ni_targ.noc_live_q && !ni_regs_fenced && limit_set &&
        node_ni_req_valid[tclass] && node_ni_req_flit[tclass].head && !ni_node_req_ready[tclass];

    // Keep the expectation and the count of the previous cycle in flops of the checker's own, so
    // the assertions compare registered values of one edge only
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        pause_expected_q <= 1'b0;
        step_expected_q <= 1'b0;
        drop_expected_q <= 1'b0;
        count_before_q <= '0;
      end else begin
        pause_expected_q <= head_held && !subordinate_held_q && !subordinate_moved_q;
        step_expected_q <= head_held && subordinate_held_q;
        drop_expected_q <= head_held && subordinate_moved_q;
        count_before_q <= wp_ni_targ.wait_count_q[tclass];
      end
    end

    assert_fence_wait_paused :
    assert property (@(posedge clk_noc) disable iff (!live)
        pause_expected_q |-> wp_ni_targ.wait_count_q[tclass] == count_before_q);
    assert_fence_wait_counted :
    assert property (@(posedge clk_noc) disable iff (!live)
        step_expected_q && count_before_q != '1 |->
        wp_ni_targ.wait_count_q[tclass] == count_before_q + 1'b1);
    assert_fence_wait_reduced :
    assert property (@(posedge clk_noc) disable iff (!live)
        drop_expected_q && count_before_q != '0 |->
        wp_ni_targ.wait_count_q[tclass] == count_before_q - 1'b1);
  end

  // Requests taken from the streams and not yet issued or answered, with their arrival order.
  // An entry is marked when it was taken while the target answers every new request, and such a
  // request is answered from the command queue, never issued. An issue takes the oldest unmarked
  // entry of its key, an answer from a write slot the oldest unmarked write, one from the command
  // queue the oldest marked write, and a read answer the one read of its src and tag (the
  // initiator's data slot). The chunks of a write burst share a key, and the command queue and
  // the write slots each let them leave in arrival order, so the oldest match is the request.
  localparam int unsigned SHADOW = 8;

  typedef struct packed {
    logic write;
    node_t src;
    logic [INI_ID_W-1:0] axi_id;
    logic [TAG_W-1:0] tag;
  } shadow_t;

  logic [NUM_CLASSES-1:0][SHADOW-1:0] shadow_valid_q;
  logic [NUM_CLASSES-1:0][SHADOW-1:0] shadow_marked_q;
  shadow_t shadow_q[NUM_CLASSES][SHADOW];
  logic [31:0] shadow_seq_q[NUM_CLASSES][SHADOW];
  logic [31:0] arrival_q;
  logic answer_mode;
  logic [NUM_CLASSES-1:0] shadow_full;
  logic [NUM_CLASSES-1:0] shadow_push;
  shadow_t [NUM_CLASSES-1:0] shadow_new;
  logic [NUM_CLASSES-1:0][SHADOW-1:0] shadow_slot;
  logic [NUM_CLASSES-1:0][SHADOW-1:0] shadow_leave;
  logic [NUM_CLASSES-1:0] issue_unknown;
  logic [NUM_CLASSES-1:0] answer_unknown;
  logic [NUM_CLASSES-1:0] issue_passes_id;

  // The target answers every new request while it is fenced or its tile is in reset
  assign answer_mode = ni_regs_fenced || !tile_rst_sync_n;

  always_comb begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      head_t head;
      head = payload_to_head(node_ni_req_flit[tclass].payload);
      shadow_push[tclass] = req_head_fire[tclass] &&
          (head.mtype == MSG_RD_REQ || head.mtype == MSG_WR_REQ);
      shadow_new[tclass] = '{
          write: head.mtype == MSG_WR_REQ,
          src: head.src,
          axi_id: head.axi_id,
          tag: head.tag
      };
      shadow_slot[tclass] = '0;
      shadow_full[tclass] = 1'b1;
      for (int slot = SHADOW - 1; slot >= 0; slot--) begin
        if (!shadow_valid_q[tclass][slot]) begin
          shadow_slot[tclass] = '0;
          shadow_slot[tclass][slot] = 1'b1;
          shadow_full[tclass] = 1'b0;
        end
      end
      shadow_leave[tclass] = '0;
      issue_unknown[tclass] = 1'b0;
      answer_unknown[tclass] = 1'b0;
      issue_passes_id[tclass] = 1'b0;

      // An issued read, an issued write and an answer each take the oldest entry of their key
      // whose mark they allow
      for (int unsigned way = 0; way < 3; way++) begin
        logic take;
        logic answer;
        logic any_mark;
        logic want_marked;
        logic found;
        logic [31:0] seq;
        int chosen;
        rsp_info_t info;
        shadow_t key;
        answer = (way == 2);
        take = answer ? ans_push[tclass] : way[0] ? (wr_alloc_valid && wr_alloc_bulk == tclass[0]) :
            (rd_alloc_valid && rd_alloc_bulk == tclass[0]);
        info = answer ? ans_info[tclass] : way[0] ? wr_alloc_info.rsp : rd_alloc_info.rsp;
        key = '{write: info.write, src: info.src, axi_id: info.axi_id, tag: info.tag};
        any_mark = answer && !info.write;
        want_marked = answer && !slot_release_now[tclass];
        found = 1'b0;
        seq = '1;
        chosen = 0;
        for (int slot = 0; slot < SHADOW; slot++) begin
          if (take && shadow_valid_q[tclass][slot] && shadow_q[tclass][slot] == key &&
              (any_mark || shadow_marked_q[tclass][slot] == want_marked) &&
              shadow_seq_q[tclass][slot] < seq) begin
            found = 1'b1;
            seq = shadow_seq_q[tclass][slot];
            chosen = slot;
          end
        end
        if (found) shadow_leave[tclass][chosen] = 1'b1;
        if (take && !found) begin
          if (answer) answer_unknown[tclass] = 1'b1;
          else issue_unknown[tclass] = 1'b1;
        end

        // An issue passes no older unmarked request of its AXI ID
        for (int slot = 0; slot < SHADOW; slot++) begin
          if (found && !answer && shadow_valid_q[tclass][slot] &&
              !shadow_marked_q[tclass][slot] && shadow_q[tclass][slot].write == key.write &&
              shadow_q[tclass][slot].src == key.src &&
              shadow_q[tclass][slot].axi_id == key.axi_id && shadow_seq_q[tclass][slot] < seq) begin
            issue_passes_id[tclass] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      shadow_valid_q <= '0;
      arrival_q <= '0;
    end else begin
      arrival_q <= arrival_q + 1'b1;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        for (int slot = 0; slot < SHADOW; slot++) begin
          if (shadow_leave[tclass][slot]) shadow_valid_q[tclass][slot] <= 1'b0;
          if (shadow_push[tclass] && shadow_slot[tclass][slot]) begin
            shadow_valid_q[tclass][slot] <= 1'b1;
            shadow_marked_q[tclass][slot] <= answer_mode;
            shadow_q[tclass][slot] <= shadow_new[tclass];
            shadow_seq_q[tclass][slot] <= arrival_q;
          end
        end
      end
    end
  end

  // Every issued request was taken from its stream unmarked, and none passes an older unmarked one
  // of its AXI ID
  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_order
    assert_shadow_room :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        shadow_push[tclass] |-> !shadow_full[tclass]);
    assert_issue_known :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !issue_unknown[tclass]);
    assert_answer_known :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !answer_unknown[tclass]);
    assert_issue_id_order :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !issue_passes_id[tclass]);
  end

endmodule
