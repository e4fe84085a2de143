// Target response injection of one traffic class

module wp_ni_targ_inject
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter traffic_class_e TCLASS = CLASS_LATENCY,
    parameter int unsigned RD_ENTRIES = 16,
    parameter int unsigned WR_ENTRIES = 16,
    parameter int unsigned BUFFERS = 8,
    parameter int unsigned ANS_DEPTH = 2,
    localparam int unsigned RD_IDX_W = $clog2(RD_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WR_ENTRIES),
    localparam int unsigned BIDX_W = $clog2(BUFFERS)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input node_t node_id,
    input logic [TIME_W-1:0] now,

    // Direct answers
    input  logic      ans_push,
    input  rsp_info_t ans_info,
    output logic      ans_ready,

    // Read table, pending entries of this class
    input  logic      [RD_ENTRIES-1:0] rd_pending,
    input  logic      [RD_ENTRIES-1:0] rd_answered,
    input  ent_info_t [RD_ENTRIES-1:0] rd_info,
    output logic                       rd_release_valid,
    output logic      [  RD_IDX_W-1:0] rd_release_index,

    // Write table, pending entries of this class
    input  logic      [WR_ENTRIES-1:0]      wr_pending,
    input  logic      [WR_ENTRIES-1:0][1:0] wr_code,
    input  ent_info_t [WR_ENTRIES-1:0]      wr_info,
    output logic                            wr_release_valid,
    output logic      [  WR_IDX_W-1:0]      wr_release_index,

    // Assembly buffer read port, data one cycle after the grant
    output logic                      buf_read_request,
    input  logic                      buf_read_grant,
    output logic    [     BIDX_W-1:0] rd_buf,
    output window_t                   rd_flit,
    input  logic    [FLIT_DATA_W-1:0] rd_data,
    input  logic    [     SIDE_W-1:0] rd_codes,
    output logic                      buf_release_valid,
    output logic    [     BIDX_W-1:0] buf_release_index,

    // Response flit stream
    output logic  ni_node_rsp_valid,
    output flit_t ni_node_rsp_flit,
    input  logic  node_ni_rsp_ready
);

  typedef enum logic [1:0] {
    SOURCE_READ   = 2'd0,
    SOURCE_WRITE  = 2'd1,
    SOURCE_ANSWER = 2'd2
  } source_e;

  localparam logic [SIDE_W-1:0] CODES_SLVERR = {(SIDE_W / 2) {wp_axi_pkg::RESP_SLVERR}};
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Packet being sent
  logic sel_valid_q;
  source_e sel_source_q;
  logic [RD_IDX_W-1:0] sel_rd_index_q;
  logic [WR_IDX_W-1:0] sel_wr_index_q;
  logic [RD_ENTRIES-1:0] sel_rd_mask_q;
  logic [WR_ENTRIES-1:0] sel_wr_mask_q;
  rsp_info_t sel_info_q;
  logic [BIDX_W-1:0] sel_buf_q;
  logic sel_error_q;
  logic [1:0] sel_code_q;
  logic [DATA_FLITS_W-1:0] flit_count_q;

  // Flit waiting for its buffer read, and the output queue
  logic fetch_valid_q;
  logic fetch_ram_q;
  flit_t fetch_flit_q;
  flit_t fetch_out_flit;
  logic out_valid;
  logic out_pop;
  logic [OUT_COUNT_W-1:0] out_count;
  logic unused_out_ready;

  logic ans_valid;
  rsp_info_t ans_head;
  logic [$clog2(ANS_DEPTH+1)-1:0] unused_ans_count;

  logic [RD_ENTRIES-1:0] rd_request;
  logic [RD_ENTRIES-1:0] rd_grant;
  logic [WR_ENTRIES-1:0] wr_request;
  logic [WR_ENTRIES-1:0] wr_grant;
  logic [2:0] source_request;
  logic [2:0] source_grant;
  logic out_space;
  logic out_room;
  logic read_needed;
  logic read_now;
  logic read_on_pop;
  logic send;
  logic send_last;
  logic pick;
  logic [RD_IDX_W-1:0] rd_grant_index;
  logic [WR_IDX_W-1:0] wr_grant_index;
  ent_info_t rd_grant_info;
  logic rd_grant_answered;
  ent_info_t wr_grant_info;
  logic [1:0] wr_grant_code;
  head_t head;
  flit_t flit;
  logic unused_wr_info;

  wp_fifo #(
      .data_t(rsp_info_t),
      .DEPTH (ANS_DEPTH)
  ) u_ans_fifo (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (1'b0),
      .push_valid(ans_push),
      .push_ready(ans_ready),
      .push_data (ans_info),
      .pop_valid (ans_valid),
      .pop_ready (send_last && sel_source_q == SOURCE_ANSWER),
      .pop_data  (ans_head),
      .count     (unused_ans_count)
  );

  // Send one flit per cycle while the queue has room for it after the fetch ahead of it. A
  // data flit of a read also needs the buffer read port.
  assign out_pop = out_valid && node_ni_rsp_ready;
  assign out_room = ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(fetch_valid_q) <
                     (OUT_COUNT_W + 1)'(OUT_DEPTH));
  assign out_space = out_room || out_pop;
  assign read_needed = (sel_source_q == SOURCE_READ) && !sel_error_q && (flit_count_q != '0);

  // Apply the ready last, because it arrives late and the buffer read request leaves at once
  assign read_now = sel_valid_q && read_needed && out_room;
  assign read_on_pop = sel_valid_q && read_needed && out_valid;
  assign buf_read_request = read_now || (read_on_pop && node_ni_rsp_ready);
  assign send = sel_valid_q && out_space && (!read_needed || buf_read_grant);
  assign send_last = send && (flit_count_q == sel_info_q.data_flits);
  assign pick = !sel_valid_q || send_last;

  // Candidates, leaving out the packet whose last flit goes now
  always_comb begin
    rd_request = rd_pending & ~sel_rd_mask_q;
    wr_request = wr_pending & ~sel_wr_mask_q;
    source_request[SOURCE_READ] = (rd_request != '0);
    source_request[SOURCE_WRITE] = (wr_request != '0);
    source_request[SOURCE_ANSWER] = ans_valid && !(sel_valid_q && sel_source_q == SOURCE_ANSWER);
  end

  wp_rr_arbiter #(
      .NUM_REQ(RD_ENTRIES)
  ) u_rd_arb (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (rd_request),
      .advance(pick && source_grant[SOURCE_READ]),
      .grant  (rd_grant)
  );

  wp_rr_arbiter #(
      .NUM_REQ(WR_ENTRIES)
  ) u_wr_arb (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (wr_request),
      .advance(pick && source_grant[SOURCE_WRITE]),
      .grant  (wr_grant)
  );

  wp_rr_arbiter #(
      .NUM_REQ(3)
  ) u_source_arb (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (source_request),
      .advance(pick),
      .grant  (source_grant)
  );

  // Read out the granted entries
  always_comb begin
    rd_grant_index = '0;
    rd_grant_info = '0;
    rd_grant_answered = 1'b0;
    for (int unsigned entry = 0; entry < RD_ENTRIES; entry++) begin
      if (rd_grant[entry]) begin
        rd_grant_index = rd_grant_index | RD_IDX_W'(entry);
        rd_grant_info = rd_grant_info | rd_info[entry];
        rd_grant_answered = rd_grant_answered | rd_answered[entry];
      end
    end
    wr_grant_index = '0;
    wr_grant_info  = '0;
    wr_grant_code  = '0;
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      if (wr_grant[entry]) begin
        wr_grant_index = wr_grant_index | WR_IDX_W'(entry);
        wr_grant_info  = wr_grant_info | wr_info[entry];
        wr_grant_code  = wr_grant_code | wr_code[entry];
      end
    end
  end

  // Register the picked packet. The grant is also kept one-hot to mask the entry being sent,
  // so the index registers drive only the release ports, which the table samples early.
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      sel_valid_q <= 1'b0;
      sel_source_q <= SOURCE_READ;
      sel_rd_index_q <= '0;
      sel_wr_index_q <= '0;
      sel_rd_mask_q <= '0;
      sel_wr_mask_q <= '0;
      flit_count_q <= '0;
    end else begin
      if (pick) begin
        sel_valid_q   <= (source_grant != '0);
        sel_rd_mask_q <= source_grant[SOURCE_READ] ? rd_grant : '0;
        sel_wr_mask_q <= source_grant[SOURCE_WRITE] ? wr_grant : '0;
        flit_count_q  <= '0;
        if (source_grant[SOURCE_READ]) begin
          sel_source_q   <= SOURCE_READ;
          sel_rd_index_q <= rd_grant_index;
        end else if (source_grant[SOURCE_WRITE]) begin
          sel_source_q   <= SOURCE_WRITE;
          sel_wr_index_q <= wr_grant_index;
        end else begin
          sel_source_q <= SOURCE_ANSWER;
        end
      end else if (send) begin
        flit_count_q <= flit_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (pick) begin
      if (source_grant[SOURCE_READ]) begin
        sel_info_q  <= rd_grant_info.rsp;
        sel_buf_q   <= BIDX_W'(rd_grant_info.buf_idx);
        sel_error_q <= rd_grant_answered;
        sel_code_q  <= wp_axi_pkg::RESP_SLVERR;
      end else if (source_grant[SOURCE_WRITE]) begin
        sel_info_q  <= wr_grant_info.rsp;
        sel_buf_q   <= '0;
        sel_error_q <= 1'b0;
        sel_code_q  <= wr_grant_code;
      end else begin
        sel_info_q  <= ans_head;
        sel_buf_q   <= '0;
        sel_error_q <= 1'b1;
        sel_code_q  <= wp_axi_pkg::RESP_SLVERR;
      end
    end
  end

  // Release table entry and buffer with the last flit
  assign rd_release_valid = send_last && sel_source_q == SOURCE_READ;
  assign rd_release_index = sel_rd_index_q;
  assign wr_release_valid = send_last && sel_source_q == SOURCE_WRITE;
  assign wr_release_index = sel_wr_index_q;
  assign buf_release_valid = rd_release_valid;
  assign buf_release_index = sel_buf_q;

  // Build the head or data flit
  assign rd_buf = sel_buf_q;
  assign rd_flit = window_t'(flit_count_q - 1'b1);

  always_comb begin
    head = '0;
    head.dst = sel_info_q.src;
    head.src = node_id;
    head.mtype = sel_info_q.write ? MSG_WR_RSP : MSG_RD_RSP;
    head.tclass = TCLASS;
    head.urgency = sel_info_q.urgency;
    head.tag = sel_info_q.tag;
    head.axi_id = sel_info_q.axi_id;
    head.data_flits = sel_info_q.data_flits;
    head.inject_time = now;
    if (sel_info_q.write) begin
      head.side = SIDE_W'(sel_code_q);
    end else begin
      head.side = sel_error_q ? CODES_SLVERR : rd_codes;
    end
    flit.vc = vc_of(TCLASS, MSG_RESPONSE);
    flit.head = (flit_count_q == '0);
    flit.tail = (flit_count_q == sel_info_q.data_flits);
    flit.payload = (flit_count_q == '0) ? head_to_payload(head) : '0;
  end

  // Fill in the buffer data one cycle after the read
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      fetch_valid_q <= 1'b0;
      fetch_ram_q   <= 1'b0;
    end else begin
      fetch_valid_q <= send;
      fetch_ram_q   <= send && read_needed;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (send) fetch_flit_q <= flit;
  end

  always_comb begin
    fetch_out_flit = fetch_flit_q;
    if (fetch_ram_q) fetch_out_flit.payload = rd_data;
  end

  wp_fifo #(
      .data_t(flit_t),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (1'b0),
      .push_valid(fetch_valid_q),
      .push_ready(unused_out_ready),
      .push_data (fetch_out_flit),
      .pop_valid (out_valid),
      .pop_ready (node_ni_rsp_ready),
      .pop_data  (ni_node_rsp_flit),
      .count     (out_count)
  );

  assign ni_node_rsp_valid = out_valid;
  assign unused_wr_info = ^{wr_grant_info.buf_idx, wr_grant_info.addr, wr_grant_info.len,
                            wr_grant_info.size, wr_grant_info.burst};

endmodule
