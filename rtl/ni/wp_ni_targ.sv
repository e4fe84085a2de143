// Target network interface

module wp_ni_targ
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned MESH_X = 6,
    parameter int unsigned MESH_Y = 6,
    parameter node_table_t NODE_TABLE = default_node_table(MESH_X, MESH_Y, 1'b0),
    parameter int unsigned RD_ENTRIES = 16,
    parameter int unsigned WR_ENTRIES = 16
) (
    input logic  clk_noc,
    input logic  rst_noc_n,
    input node_t node_id,
    input logic  tile_rst_sync_n,

    // Subordinate port
    output wp_axi_pkg::tgt256_req_t ni_tile_axi_req,
    input  wp_axi_pkg::tgt256_rsp_t tile_ni_axi_rsp,

    // Handshakes where the fence counts look, the 64-bit side at a peripheral node
    input wp_axi_pkg::handshake_t node_ni_count_port,

    // Request streams from the node, index 0 latency and 1 bulk
    input  logic  [NUM_CLASSES-1:0] node_ni_req_valid,
    input  flit_t [NUM_CLASSES-1:0] node_ni_req_flit,
    output logic  [NUM_CLASSES-1:0] ni_node_req_ready,

    // Response streams to the node
    output logic  [NUM_CLASSES-1:0] ni_node_rsp_valid,
    output flit_t [NUM_CLASSES-1:0] ni_node_rsp_flit,
    input  logic  [NUM_CLASSES-1:0] node_ni_rsp_ready,

    // Registers
    input  tgt_cfg_t regs_ni_cfg,
    input  logic     regs_ni_fence_clear,
    output logic     ni_regs_fenced,

    // Port fence handshake
    output logic ni_port_fence,
    input  logic port_ni_fenced,
    input  logic port_ni_idle
);

  // One assembly buffer per two read entries; a quarter of the entries and an eighth of the
  // buffers are held for the latency class
  localparam int unsigned BUFFERS = RD_ENTRIES / 2;
  localparam int unsigned RD_RESERVE = RD_ENTRIES / 4;
  localparam int unsigned WR_RESERVE = WR_ENTRIES / 4;
  localparam int unsigned BUF_RESERVE = BUFFERS / 8;
  localparam int unsigned RD_IDX_W = $clog2(RD_ENTRIES);
  localparam int unsigned WR_IDX_W = $clog2(WR_ENTRIES);
  localparam int unsigned BIDX_W = $clog2(BUFFERS);
  localparam int unsigned RD_COUNT_W = $clog2(RD_ENTRIES + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WR_ENTRIES + 1);
  localparam int unsigned BCOUNT_W = $clog2(BUFFERS + 1);

  // Reset state
  logic noc_live_q;
  logic tile_live;
  logic answer_mode;
  logic fenced_q;
  logic port_fence_q;
  logic port_release;
  logic issue_hold;
  logic wgen_idle;
  logic [STALL_LIMIT_W-1:0] stall_count_q;
  logic [TIME_W-1:0] now_q;

  // Age condition
  logic counts_enabled;
  logic [NUM_CLASSES-1:0] head_waiting;
  logic subordinate_holds;
  logic subordinate_holds_q;
  logic subordinate_moves_q;
  logic [NUM_CLASSES-1:0][STALL_LIMIT_W-1:0] wait_count_q;
  logic [NUM_CLASSES-1:0] wait_exceeded;
  logic wait_over_q;
  logic fence_trip;

  // Intake
  logic [NUM_CLASSES-1:0] intake_valid;
  logic [NUM_CLASSES-1:0] intake_ready;
  logic [NUM_CLASSES-1:0] cmd_valid;
  req_t [NUM_CLASSES-1:0] cmd_req;
  logic [NUM_CLASSES-1:0] cmd_answer;
  logic [NUM_CLASSES-1:0] cmd_pop;
  logic [NUM_CLASSES-1:0] slot_valid;
  req_t [NUM_CLASSES-1:0] slot_req;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] slot_index;
  logic [NUM_CLASSES-1:0] slot_issue;
  logic [NUM_CLASSES-1:0] slot_release_now;
  logic [SLOT_W-1:0] wgen_slot;
  window_t wgen_flit;
  logic [NUM_CLASSES-1:0][FLIT_DATA_W-1:0] wgen_data;
  lanes_t [NUM_CLASSES-1:0] wgen_strb;
  logic [NUM_CLASSES-1:0] wgen_release_valid;
  logic [SLOT_W-1:0] wgen_release_index;

  // Answers and issue
  logic [NUM_CLASSES-1:0] ans_push;
  rsp_info_t [NUM_CLASSES-1:0] ans_info;
  logic [NUM_CLASSES-1:0] ans_ready;
  logic job_push;
  wjob_t job;
  logic job_ready;

  // Read table
  logic rd_ready_lat;
  logic rd_ready_bulk;
  logic [RD_IDX_W-1:0] unused_rd_alloc_index;
  logic rd_alloc_valid;
  logic rd_alloc_bulk;
  ent_info_t rd_alloc_info;
  logic rd_rsp_valid;
  logic [wp_axi_pkg::TGT_ID_W-1:0] rd_rsp_id;
  logic rd_rsp_last;
  logic rd_rsp_hit;
  logic [RD_IDX_W-1:0] rd_rsp_index;
  logic rd_rsp_answered;
  ent_info_t rd_rsp_info;
  logic rd_fill_done_valid;
  logic [RD_IDX_W-1:0] rd_fill_done_index;
  logic [NUM_CLASSES-1:0] rd_release_valid;
  logic [NUM_CLASSES-1:0][RD_IDX_W-1:0] rd_release_index;
  logic [RD_ENTRIES-1:0] rd_pending;
  logic [RD_ENTRIES-1:0] rd_bulk;
  logic [RD_ENTRIES-1:0] rd_answered;
  logic [RD_ENTRIES-1:0][1:0] unused_rd_code;
  ent_info_t [RD_ENTRIES-1:0] rd_info;
  logic rd_outstanding;
  logic [RD_COUNT_W-1:0] rd_busy_count;
  logic [RD_COUNT_W-1:0] rd_bulk_count;

  // Buffers
  logic buf_ready_lat;
  logic buf_ready_bulk;
  logic [BIDX_W-1:0] buf_alloc_index;
  logic buf_alloc_valid;
  logic [NUM_CLASSES-1:0] buf_release_valid;
  logic [NUM_CLASSES-1:0][BIDX_W-1:0] buf_release_index;
  logic [NUM_CLASSES-1:0][BIDX_W-1:0] rd_buf;
  window_t [NUM_CLASSES-1:0] rd_flit;
  logic [NUM_CLASSES-1:0] buf_read_request;
  logic [NUM_CLASSES-1:0] buf_read_grant;
  logic [FLIT_DATA_W-1:0] rd_data;
  logic [NUM_CLASSES-1:0][SIDE_W-1:0] rd_codes;
  logic [BCOUNT_W-1:0] buf_busy_count;

  // Write table
  logic wr_ready_lat;
  logic wr_ready_bulk;
  logic [WR_IDX_W-1:0] unused_wr_alloc_index;
  logic wr_alloc_valid;
  logic wr_alloc_bulk;
  ent_info_t wr_alloc_info;
  logic b_ready_q;
  logic b0_valid_q;
  wp_axi_pkg::tgt_b_t b0_q;
  logic unused_wr_hit;
  logic [WR_IDX_W-1:0] unused_wr_rsp_index;
  logic unused_wr_answered;
  ent_info_t unused_wr_rsp_info;
  logic [NUM_CLASSES-1:0] wr_release_valid;
  logic [NUM_CLASSES-1:0][WR_IDX_W-1:0] wr_release_index;
  logic [WR_ENTRIES-1:0] wr_pending;
  logic [WR_ENTRIES-1:0] wr_bulk;
  logic [WR_ENTRIES-1:0] unused_wr_answered_vector;
  logic [WR_ENTRIES-1:0][1:0] wr_code;
  ent_info_t [WR_ENTRIES-1:0] wr_info;
  logic wr_outstanding;
  logic [WR_COUNT_W-1:0] wr_busy_count;
  logic [WR_COUNT_W-1:0] wr_bulk_count;

  // Subordinate port pieces
  logic ar_valid;
  wp_axi_pkg::tgt_ax_t ar;
  logic aw_valid;
  wp_axi_pkg::tgt_ax_t aw;
  logic w_valid;
  wp_axi_pkg::w256_t w;
  logic r_ready;
  logic request_waiting;
  logic port_activity;
  logic unused_params;

  assign tile_live   = tile_rst_sync_n;
  assign answer_mode = fenced_q || !tile_live;

  // Hold request streams not ready until the network reset has ended
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      noc_live_q <= 1'b0;
      now_q <= '0;
    end else begin
      noc_live_q <= 1'b1;
      now_q <= now_q + 1'b1;
    end
  end

  assign intake_valid = node_ni_req_valid & {NUM_CLASSES{noc_live_q}};
  assign ni_node_req_ready = intake_ready & {NUM_CLASSES{noc_live_q}};

  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_intake
    wp_ni_targ_intake u_intake (
        .clk_noc           (clk_noc),
        .rst_noc_n         (rst_noc_n),
        .answer_mode       (answer_mode),
        .flush_issued      (!tile_live),
        .node_ni_req_valid (intake_valid[tclass]),
        .node_ni_req_flit  (node_ni_req_flit[tclass]),
        .ni_node_req_ready (intake_ready[tclass]),
        .cmd_valid         (cmd_valid[tclass]),
        .cmd_req           (cmd_req[tclass]),
        .cmd_answer        (cmd_answer[tclass]),
        .cmd_pop           (cmd_pop[tclass]),
        .slot_valid        (slot_valid[tclass]),
        .slot_req          (slot_req[tclass]),
        .slot_index        (slot_index[tclass]),
        .slot_issue        (slot_issue[tclass]),
        .slot_release_now  (slot_release_now[tclass]),
        .wgen_release_valid(wgen_release_valid[tclass]),
        .wgen_release_index(wgen_release_index),
        .wgen_slot         (wgen_slot),
        .wgen_flit         (wgen_flit),
        .wgen_data         (wgen_data[tclass]),
        .wgen_strb         (wgen_strb[tclass])
    );
  end

  wp_ni_targ_issue #(
      .BUFFERS(BUFFERS)
  ) u_issue (
      .clk_noc         (clk_noc),
      .rst_noc_n       (rst_noc_n),
      .tile_live       (tile_live),
      .answer_mode     (answer_mode),
      .issue_hold      (issue_hold),
      .cmd_valid       (cmd_valid),
      .cmd_req         (cmd_req),
      .cmd_answer      (cmd_answer),
      .cmd_pop         (cmd_pop),
      .slot_valid      (slot_valid),
      .slot_req        (slot_req),
      .slot_index      (slot_index),
      .slot_issue      (slot_issue),
      .slot_release_now(slot_release_now),
      .ans_push        (ans_push),
      .ans_info        (ans_info),
      .ans_ready       (ans_ready),
      .rd_ready_lat    (rd_ready_lat),
      .rd_ready_bulk   (rd_ready_bulk),
      .rd_alloc_valid  (rd_alloc_valid),
      .rd_alloc_bulk   (rd_alloc_bulk),
      .rd_alloc_info   (rd_alloc_info),
      .buf_ready_lat   (buf_ready_lat),
      .buf_ready_bulk  (buf_ready_bulk),
      .buf_alloc_index (buf_alloc_index),
      .buf_alloc_valid (buf_alloc_valid),
      .wr_ready_lat    (wr_ready_lat),
      .wr_ready_bulk   (wr_ready_bulk),
      .wr_alloc_valid  (wr_alloc_valid),
      .wr_alloc_bulk   (wr_alloc_bulk),
      .wr_alloc_info   (wr_alloc_info),
      .job_push        (job_push),
      .job             (job),
      .job_ready       (job_ready),
      .ni_tile_ar_valid(ar_valid),
      .ni_tile_ar      (ar),
      .tile_ni_ar_ready(tile_ni_axi_rsp.ar_ready),
      .ni_tile_aw_valid(aw_valid),
      .ni_tile_aw      (aw),
      .tile_ni_aw_ready(tile_ni_axi_rsp.aw_ready)
  );

  wp_ni_targ_wgen u_wgen (
      .clk_noc           (clk_noc),
      .rst_noc_n         (rst_noc_n),
      .tile_live         (tile_live),
      .answer_all        (fenced_q),
      .job_push          (job_push),
      .job               (job),
      .job_ready         (job_ready),
      .wgen_slot         (wgen_slot),
      .wgen_flit         (wgen_flit),
      .wgen_data         (wgen_data),
      .wgen_strb         (wgen_strb),
      .wgen_release_valid(wgen_release_valid),
      .wgen_release_index(wgen_release_index),
      .ni_tile_w_valid   (w_valid),
      .ni_tile_w         (w),
      .tile_ni_w_ready   (tile_ni_axi_rsp.w_ready),
      .idle              (wgen_idle)
  );

  // Read tracking and data
  wp_ni_targ_table #(
      .ENTRIES   (RD_ENTRIES),
      .RESERVE   (RD_RESERVE),
      .FILL_STAGE(1'b1)
  ) u_rd_table (
      .clk_noc         (clk_noc),
      .rst_noc_n       (rst_noc_n),
      .alloc_ready_lat (rd_ready_lat),
      .alloc_ready_bulk(rd_ready_bulk),
      .alloc_index     (unused_rd_alloc_index),
      .alloc_valid     (rd_alloc_valid),
      .alloc_bulk      (rd_alloc_bulk),
      .alloc_info      (rd_alloc_info),
      .rsp_valid       (rd_rsp_valid),
      .rsp_id          (rd_rsp_id),
      .rsp_last        (rd_rsp_last),
      .rsp_code        (wp_axi_pkg::RESP_OKAY),
      .rsp_hit         (rd_rsp_hit),
      .rsp_index       (rd_rsp_index),
      .rsp_answered    (rd_rsp_answered),
      .rsp_info        (rd_rsp_info),
      .fill_done_valid (rd_fill_done_valid),
      .fill_done_index (rd_fill_done_index),
      .answer_all      (fenced_q),
      .flush_all       (!tile_live),
      .release_valid   (rd_release_valid),
      .release_index   (rd_release_index),
      .pending         (rd_pending),
      .bulk            (rd_bulk),
      .answered        (rd_answered),
      .code            (unused_rd_code),
      .info            (rd_info),
      .outstanding     (rd_outstanding),
      .busy_count      (rd_busy_count),
      .bulk_count      (rd_bulk_count)
  );

  wp_ni_targ_rdata #(
      .ENTRIES(RD_ENTRIES),
      .BUFFERS(BUFFERS),
      .RESERVE(BUF_RESERVE)
  ) u_rdata (
      .clk_noc          (clk_noc),
      .rst_noc_n        (rst_noc_n),
      .tile_live        (tile_live),
      .tile_ni_r_valid  (tile_ni_axi_rsp.r_valid),
      .tile_ni_r        (tile_ni_axi_rsp.r),
      .ni_tile_r_ready  (r_ready),
      .rsp_valid        (rd_rsp_valid),
      .rsp_id           (rd_rsp_id),
      .rsp_last         (rd_rsp_last),
      .rsp_hit          (rd_rsp_hit),
      .rsp_index        (rd_rsp_index),
      .rsp_answered     (rd_rsp_answered),
      .rsp_info         (rd_rsp_info),
      .fill_done_valid  (rd_fill_done_valid),
      .fill_done_index  (rd_fill_done_index),
      .buf_ready_lat    (buf_ready_lat),
      .buf_ready_bulk   (buf_ready_bulk),
      .buf_alloc_index  (buf_alloc_index),
      .buf_alloc_valid  (buf_alloc_valid),
      .buf_release_valid(buf_release_valid),
      .buf_release_index(buf_release_index),
      .buf_read_request (buf_read_request),
      .buf_read_grant   (buf_read_grant),
      .rd_buf           (rd_buf),
      .rd_flit          (rd_flit),
      .rd_data          (rd_data),
      .rd_codes         (rd_codes),
      .buf_busy_count   (buf_busy_count)
  );

  // Write responses, registered before the match
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      b_ready_q  <= 1'b0;
      b0_valid_q <= 1'b0;
    end else begin
      b_ready_q  <= tile_live;
      b0_valid_q <= tile_ni_axi_rsp.b_valid && b_ready_q && tile_live;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (tile_ni_axi_rsp.b_valid && b_ready_q && tile_live) b0_q <= tile_ni_axi_rsp.b;
  end

  wp_ni_targ_table #(
      .ENTRIES   (WR_ENTRIES),
      .RESERVE   (WR_RESERVE),
      .FILL_STAGE(1'b0)
  ) u_wr_table (
      .clk_noc         (clk_noc),
      .rst_noc_n       (rst_noc_n),
      .alloc_ready_lat (wr_ready_lat),
      .alloc_ready_bulk(wr_ready_bulk),
      .alloc_index     (unused_wr_alloc_index),
      .alloc_valid     (wr_alloc_valid),
      .alloc_bulk      (wr_alloc_bulk),
      .alloc_info      (wr_alloc_info),
      .rsp_valid       (b0_valid_q),
      .rsp_id          (b0_q.id),
      .rsp_last        (1'b1),
      .rsp_code        (b0_q.resp),
      .rsp_hit         (unused_wr_hit),
      .rsp_index       (unused_wr_rsp_index),
      .rsp_answered    (unused_wr_answered),
      .rsp_info        (unused_wr_rsp_info),
      .fill_done_valid (1'b0),
      .fill_done_index ('0),
      .answer_all      (fenced_q),
      .flush_all       (!tile_live),
      .release_valid   (wr_release_valid),
      .release_index   (wr_release_index),
      .pending         (wr_pending),
      .bulk            (wr_bulk),
      .answered        (unused_wr_answered_vector),
      .code            (wr_code),
      .info            (wr_info),
      .outstanding     (wr_outstanding),
      .busy_count      (wr_busy_count),
      .bulk_count      (wr_bulk_count)
  );

  // Response injection per class
  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_inject
    wp_ni_targ_inject #(
        .TCLASS    (traffic_class_e'(tclass)),
        .RD_ENTRIES(RD_ENTRIES),
        .WR_ENTRIES(WR_ENTRIES),
        .BUFFERS   (BUFFERS)
    ) u_inject (
        .clk_noc          (clk_noc),
        .rst_noc_n        (rst_noc_n),
        .node_id          (node_id),
        .now              (now_q),
        .ans_push         (ans_push[tclass]),
        .ans_info         (ans_info[tclass]),
        .ans_ready        (ans_ready[tclass]),
        .rd_pending       (rd_pending & (tclass != 0 ? rd_bulk : ~rd_bulk)),
        .rd_answered      (rd_answered),
        .rd_info          (rd_info),
        .rd_release_valid (rd_release_valid[tclass]),
        .rd_release_index (rd_release_index[tclass]),
        .wr_pending       (wr_pending & (tclass != 0 ? wr_bulk : ~wr_bulk)),
        .wr_code          (wr_code),
        .wr_info          (wr_info),
        .wr_release_valid (wr_release_valid[tclass]),
        .wr_release_index (wr_release_index[tclass]),
        .buf_read_request (buf_read_request[tclass]),
        .buf_read_grant   (buf_read_grant[tclass]),
        .rd_buf           (rd_buf[tclass]),
        .rd_flit          (rd_flit[tclass]),
        .rd_data          (rd_data),
        .rd_codes         (rd_codes[tclass]),
        .buf_release_valid(buf_release_valid[tclass]),
        .buf_release_index(buf_release_index[tclass]),
        .ni_node_rsp_valid(ni_node_rsp_valid[tclass]),
        .ni_node_rsp_flit (ni_node_rsp_flit[tclass]),
        .node_ni_rsp_ready(node_ni_rsp_ready[tclass])
    );
  end

  // Subordinate port
  always_comb begin
    ni_tile_axi_req = '0;
    ni_tile_axi_req.ar_valid = ar_valid;
    ni_tile_axi_req.ar = ar;
    ni_tile_axi_req.aw_valid = aw_valid;
    ni_tile_axi_req.aw = aw;
    ni_tile_axi_req.w_valid = w_valid;
    ni_tile_axi_req.w = w;
    ni_tile_axi_req.r_ready = r_ready;
    ni_tile_axi_req.b_ready = b_ready_q && tile_live;
  end

  // Fence: count cycles with work for the subordinate and no progress at its port
  assign request_waiting = node_ni_count_port.ar_valid || node_ni_count_port.aw_valid ||
      node_ni_count_port.w_valid || rd_outstanding || wr_outstanding;
  assign port_activity = (node_ni_count_port.ar_valid && node_ni_count_port.ar_ready) ||
      (node_ni_count_port.aw_valid && node_ni_count_port.aw_ready) ||
      (node_ni_count_port.w_valid && node_ni_count_port.w_ready) ||
      (node_ni_count_port.r_valid && node_ni_count_port.r_ready) ||
      (node_ni_count_port.b_valid && node_ni_count_port.b_ready);

  // Find cycles in which the subordinate holds back work it has been given
  assign subordinate_holds = (node_ni_count_port.ar_valid && !node_ni_count_port.ar_ready) ||
      (node_ni_count_port.aw_valid && !node_ni_count_port.aw_ready) ||
      (node_ni_count_port.w_valid && !node_ni_count_port.w_ready) ||
      (!node_ni_count_port.ar_valid && !node_ni_count_port.aw_valid &&
       !node_ni_count_port.w_valid && (rd_outstanding || wr_outstanding) &&
       !node_ni_count_port.r_valid && !node_ni_count_port.b_valid);

  // Register the hold to keep the ID chain reductions off the counter path. A held cycle is
  // therefore counted one cycle later, and only if the head still waits then.
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      subordinate_holds_q <= 1'b0;
      subordinate_moves_q <= 1'b0;
    end else begin
      subordinate_holds_q <= subordinate_holds;
      subordinate_moves_q <= request_waiting && !subordinate_holds;
    end
  end

  // Hold both counts at zero while the stall limit is 0. The compare would always hold then and
  // leave a stale trip for the first non-zero limit.
  assign counts_enabled = regs_ni_cfg.stall_limit != '0;

  // Count held cycles up and cycles of progress down while a stream's head waits
  always_comb begin
    for (int unsigned tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      head_waiting[tclass] = node_ni_req_valid[tclass] && node_ni_req_flit[tclass].head &&
          !ni_node_req_ready[tclass] && noc_live_q && !answer_mode;
      wait_exceeded[tclass] = head_waiting[tclass] && subordinate_holds_q && counts_enabled &&
          (wait_count_q[tclass] >= regs_ni_cfg.stall_limit);
    end
  end

  // Register the compare, so the fence follows the first cycle past the limit by two cycles
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      wait_count_q <= '0;
      wait_over_q  <= 1'b0;
    end else begin
      for (int unsigned tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        if (!head_waiting[tclass] || !counts_enabled) begin
          wait_count_q[tclass] <= '0;
        end else if (subordinate_holds_q && wait_count_q[tclass] != '1) begin
          wait_count_q[tclass] <= wait_count_q[tclass] + 1'b1;
        end else if (subordinate_moves_q && wait_count_q[tclass] != '0) begin
          wait_count_q[tclass] <= wait_count_q[tclass] - 1'b1;
        end
      end
      wait_over_q <= (wait_exceeded != '0) && !fenced_q && !regs_ni_fence_clear;
    end
  end

  assign fence_trip = counts_enabled && ((stall_count_q >= regs_ni_cfg.stall_limit) || wait_over_q);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      fenced_q <= 1'b0;
      stall_count_q <= '0;
    end else begin
      if (regs_ni_fence_clear) begin
        fenced_q <= 1'b0;
      end else if (fence_trip) begin
        fenced_q <= 1'b1;
      end
      if (regs_ni_fence_clear || fenced_q || !tile_live || !counts_enabled || !request_waiting ||
          port_activity) begin
        stall_count_q <= '0;
      end else if (stall_count_q != '1) begin
        stall_count_q <= stall_count_q + 1'b1;
      end
    end
  end

  assign ni_regs_fenced = fenced_q;

  // Hold the port fence until the port has acknowledged it and every request issued before the
  // fence has left the network side. The port drops what it sees while fenced, so no new AR or
  // AW is issued until its fence state, synchronized back, has fallen.
  assign port_release = !fenced_q && port_ni_fenced && port_ni_idle && !ar_valid && !aw_valid &&
      wgen_idle;

  // Set the request with the fence flop itself, so the port is not a cycle behind
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      port_fence_q <= 1'b0;
    end else begin
      port_fence_q <= (!regs_ni_fence_clear && (fence_trip || fenced_q)) ||
          (port_fence_q && !port_release);
    end
  end

  assign ni_port_fence = port_fence_q;
  assign issue_hold = port_fence_q || port_ni_fenced;
  assign unused_params = ^{MESH_X, MESH_Y, NODE_TABLE, unused_rd_alloc_index,
                           unused_rd_code, unused_wr_alloc_index, unused_wr_hit,
                           unused_wr_rsp_index, unused_wr_answered, unused_wr_rsp_info,
                           unused_wr_answered_vector, rd_busy_count, rd_bulk_count,
                           wr_busy_count, wr_bulk_count, buf_busy_count};

endmodule
