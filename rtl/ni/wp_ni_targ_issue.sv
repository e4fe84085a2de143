// Target AR and AW issue with table and buffer allocation

module wp_ni_targ_issue
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter  int unsigned BUFFERS = 8,
    localparam int unsigned BIDX_W  = $clog2(BUFFERS)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_live,
    input logic answer_mode,
    input logic issue_hold,

    // Command queues
    input  logic [NUM_CLASSES-1:0] cmd_valid,
    input  req_t [NUM_CLASSES-1:0] cmd_req,
    input  logic [NUM_CLASSES-1:0] cmd_answer,
    output logic [NUM_CLASSES-1:0] cmd_pop,

    // Complete writes
    input  logic [NUM_CLASSES-1:0]             slot_valid,
    input  req_t [NUM_CLASSES-1:0]             slot_req,
    input  logic [NUM_CLASSES-1:0][SLOT_W-1:0] slot_index,
    output logic [NUM_CLASSES-1:0]             slot_issue,
    output logic [NUM_CLASSES-1:0]             slot_release_now,

    // Direct answers
    output logic      [NUM_CLASSES-1:0] ans_push,
    output rsp_info_t [NUM_CLASSES-1:0] ans_info,
    input  logic      [NUM_CLASSES-1:0] ans_ready,

    // Read table and buffers
    input  logic                   rd_ready_lat,
    input  logic                   rd_ready_bulk,
    output logic                   rd_alloc_valid,
    output logic                   rd_alloc_bulk,
    output ent_info_t              rd_alloc_info,
    input  logic                   buf_ready_lat,
    input  logic                   buf_ready_bulk,
    input  logic      [BIDX_W-1:0] buf_alloc_index,
    output logic                   buf_alloc_valid,

    // Write table
    input  logic      wr_ready_lat,
    input  logic      wr_ready_bulk,
    output logic      wr_alloc_valid,
    output logic      wr_alloc_bulk,
    output ent_info_t wr_alloc_info,

    // Write beat jobs
    output logic  job_push,
    output wjob_t job,
    input  logic  job_ready,

    // Address channels
    output logic                ni_tile_ar_valid,
    output wp_axi_pkg::tgt_ax_t ni_tile_ar,
    input  logic                tile_ni_ar_ready,
    output logic                ni_tile_aw_valid,
    output wp_axi_pkg::tgt_ax_t ni_tile_aw,
    input  logic                tile_ni_aw_ready
);

  logic ar_valid_q;
  wp_axi_pkg::tgt_ax_t ar_q;
  logic aw_valid_q;
  wp_axi_pkg::tgt_ax_t aw_q;

  logic ar_free;
  logic aw_free;
  logic [NUM_CLASSES-1:0] rd_answer;
  logic [NUM_CLASSES-1:0] rd_can_issue;
  logic [NUM_CLASSES-1:0] wr_answer;
  logic [NUM_CLASSES-1:0] wr_can_issue;
  logic rd_pick_bulk;
  logic wr_pick_bulk;
  req_t rd_pick;
  req_t wr_pick;

  assign ar_free = !ar_valid_q || tile_ni_ar_ready;
  assign aw_free = !aw_valid_q || tile_ni_aw_ready;

  // Classify queue heads: answer directly, or issue with resources held. A command queue head
  // marked to answer is never issued.
  always_comb begin
    for (int unsigned tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      rd_answer[tclass] = cmd_valid[tclass] && (cmd_answer[tclass] || answer_mode) &&
          ans_ready[tclass];
      wr_answer[tclass] = slot_valid[tclass] && answer_mode && ans_ready[tclass] &&
          !rd_answer[tclass];
    end
    rd_can_issue[0] = cmd_valid[0] && !cmd_answer[0] && !answer_mode && !issue_hold &&
        ar_free && rd_ready_lat && buf_ready_lat;
    rd_can_issue[1] = cmd_valid[1] && !cmd_answer[1] && !answer_mode && !issue_hold &&
        ar_free && rd_ready_bulk && buf_ready_bulk;
    wr_can_issue[0] = slot_valid[0] && !answer_mode && !issue_hold && aw_free && job_ready &&
        wr_ready_lat;
    wr_can_issue[1] = slot_valid[1] && !answer_mode && !issue_hold && aw_free && job_ready &&
        wr_ready_bulk;
  end

  // Latency class first
  assign rd_pick_bulk = !rd_can_issue[0];
  assign wr_pick_bulk = !wr_can_issue[0];
  assign rd_pick = cmd_req[rd_pick_bulk];
  assign wr_pick = slot_req[wr_pick_bulk];
  assign rd_alloc_valid = |rd_can_issue;
  assign rd_alloc_bulk = rd_pick_bulk;
  assign buf_alloc_valid = rd_alloc_valid;
  assign wr_alloc_valid = |wr_can_issue;
  assign wr_alloc_bulk = wr_pick_bulk;

  always_comb begin
    rd_alloc_info = '0;
    rd_alloc_info.rsp = rd_pick.rsp;
    rd_alloc_info.buf_idx = BUF_W'(buf_alloc_index);
    rd_alloc_info.addr = chunk_addr_t'(rd_pick.ax.addr);
    rd_alloc_info.len = rd_pick.ax.len;
    rd_alloc_info.size = rd_pick.ax.size;
    rd_alloc_info.burst = rd_pick.ax.burst;
    wr_alloc_info = '0;
    wr_alloc_info.rsp = wr_pick.rsp;
  end

  always_comb begin
    for (int unsigned tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      cmd_pop[tclass] = rd_answer[tclass] || (rd_alloc_valid && rd_pick_bulk == tclass[0]);
      slot_issue[tclass] = wr_answer[tclass] || (wr_alloc_valid && wr_pick_bulk == tclass[0]);
      slot_release_now[tclass] = wr_answer[tclass];
      ans_push[tclass] = rd_answer[tclass] || wr_answer[tclass];
      ans_info[tclass] = rd_answer[tclass] ? cmd_req[tclass].rsp : slot_req[tclass].rsp;
    end
  end

  // Write beat job follows its AW
  assign job_push = wr_alloc_valid;
  always_comb begin
    job.bulk  = wr_pick_bulk;
    job.slot  = slot_index[wr_pick_bulk];
    job.addr  = chunk_addr_t'(wr_pick.ax.addr);
    job.len   = wr_pick.ax.len;
    job.size  = wr_pick.ax.size;
    job.burst = wr_pick.ax.burst;
  end

  // Address channel registers
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
    end else if (!tile_live) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
    end else begin
      if (rd_alloc_valid) begin
        ar_valid_q <= 1'b1;
      end else if (tile_ni_ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (wr_alloc_valid) begin
        aw_valid_q <= 1'b1;
      end else if (tile_ni_aw_ready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (rd_alloc_valid) ar_q <= rd_pick.ax;
    if (wr_alloc_valid) aw_q <= wr_pick.ax;
  end

  assign ni_tile_ar_valid = ar_valid_q && tile_live;
  assign ni_tile_ar = ar_q;
  assign ni_tile_aw_valid = aw_valid_q && tile_live;
  assign ni_tile_aw = aw_q;

endmodule
