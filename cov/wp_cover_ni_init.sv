// Initiator port cover points

module wp_cover_ni_init
  import wp_pkg::*;
(
    input logic                      clk_noc,
    input logic                      rst_noc_n,
    input logic                      tile_rst_sync_n,
    input wp_axi_pkg::ini256_req_t   tile_ni_axi_req,
    input wp_axi_pkg::ini256_rsp_t   ni_tile_axi_rsp,
    input logic                      ni_regs_drain_busy,
    input err_event_t                ni_regs_err,
    input fw_cfg_t                   regs_ni_fw,
    input logic  [NUM_CLASSES-1:0]   ni_node_req_valid,
    input flit_t [NUM_CLASSES-1:0]   ni_node_req_flit,
    input logic  [NUM_CLASSES-1:0]   node_ni_req_ready,
    input logic  [NUM_CLASSES-1:0]   node_ni_rsp_valid,
    input flit_t [NUM_CLASSES-1:0]   node_ni_rsp_flit,
    input logic  [NUM_CLASSES-1:0]   ni_node_rsp_ready,
    input logic  [NUM_CLASSES-1:0]   reg_wait,
    input logic  [NUM_CLASSES-1:0]   reg_pass
);

  import wp_axi_pkg::*;

  localparam int unsigned CHUNK_BYTES = 128;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned WRITES_W = 8;

  logic aw_fire;
  logic ar_fire;
  logic w_fire;
  logic b_fire;
  logic r_fire;
  ini_ax_t ax;
  logic [BYTES_W-1:0] ax_bytes;
  logic [AXI_ADDR_W-1:0] size_mask;

  assign aw_fire = tile_ni_axi_req.aw_valid && ni_tile_axi_rsp.aw_ready;
  assign ar_fire = tile_ni_axi_req.ar_valid && ni_tile_axi_rsp.ar_ready;
  assign w_fire = tile_ni_axi_req.w_valid && ni_tile_axi_rsp.w_ready;
  assign b_fire = ni_tile_axi_rsp.b_valid && tile_ni_axi_req.b_ready;
  assign r_fire = ni_tile_axi_rsp.r_valid && tile_ni_axi_req.r_ready;

  // Pick the address of the handshake, AW first
  assign ax = aw_fire ? tile_ni_axi_req.aw : tile_ni_axi_req.ar;
  assign ax_bytes = (BYTES_W'(ax.len) + 1'b1) << ax.size;
  assign size_mask = (AXI_ADDR_W'(1) << ax.size) - 1'b1;

  // Mark every ID with a write chunk injected and no B returned since
  logic [2**INI_ID_W-1:0] write_sent_q;
  logic [2**INI_ID_W-1:0] write_sent_next;
  head_t sent_head;

  always_comb begin
    write_sent_next = write_sent_q;
    if (b_fire) write_sent_next[ni_tile_axi_rsp.b.id] = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      sent_head = payload_to_head(ni_node_req_flit[c].payload);
      if (ni_node_req_valid[c] && node_ni_req_ready[c] && ni_node_req_flit[c].head &&
          sent_head.mtype == MSG_WR_REQ) begin
        write_sent_next[sent_head.axi_id] = 1'b1;
      end
    end
  end

  // Count the writes accepted at the port whose W beats have not started
  logic [WRITES_W-1:0] aw_ahead_q;
  logic w_open_q;
  logic write_without_data;

  assign write_without_data = aw_ahead_q > WRITES_W'(w_open_q);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      write_sent_q <= '0;
      aw_ahead_q <= '0;
      w_open_q <= 1'b0;
    end else if (!tile_rst_sync_n) begin
      write_sent_q <= '0;
      aw_ahead_q <= '0;
      w_open_q <= 1'b0;
    end else begin
      write_sent_q <= write_sent_next;
      if (aw_fire && !(w_fire && tile_ni_axi_req.w.last)) begin
        aw_ahead_q <= aw_ahead_q + 1'b1;
      end else if (!aw_fire && w_fire && tile_ni_axi_req.w.last && aw_ahead_q != '0) begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
      if (w_fire) w_open_q <= !tile_ni_axi_req.w.last;
    end
  end

  // Keep the targets of the read packets of every ID in injection order. A response head that
  // matches a later packet than the first one came back ahead of an older read to another target.
  node_t read_targets[2**INI_ID_W][$];
  logic read_reversed_q;

  always @(posedge clk_noc or negedge rst_noc_n) begin
    head_t head;
    int match;
    if (!rst_noc_n || !tile_rst_sync_n) begin
      foreach (read_targets[id]) read_targets[id].delete();
      read_reversed_q <= 1'b0;
    end else begin
      read_reversed_q <= 1'b0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        head = payload_to_head(ni_node_req_flit[c].payload);
        if (ni_node_req_valid[c] && node_ni_req_ready[c] && ni_node_req_flit[c].head &&
            head.mtype == MSG_RD_REQ) begin
          read_targets[head.axi_id].push_back(head.dst);
        end
        head = payload_to_head(node_ni_rsp_flit[c].payload);
        if (node_ni_rsp_valid[c] && ni_node_rsp_ready[c] && node_ni_rsp_flit[c].head &&
            head.mtype == MSG_RD_RSP) begin
          match = -1;
          foreach (read_targets[head.axi_id][index]) begin
            if (match < 0 && read_targets[head.axi_id][index] == head.src) match = index;
          end
          if (match > 0) read_reversed_q <= 1'b1;
          if (match >= 0) read_targets[head.axi_id].delete(match);
        end
      end
    end
  end

  // Firewall with no region enabled
  logic no_region;

  always_comb begin
    no_region = regs_ni_fw.enable;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      if (regs_ni_fw.region[region].enable) no_region = 1'b0;
    end
  end

  // Burst kinds at the port
  burst_incr :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.burst == BURST_INCR);

  burst_wrap :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.burst == BURST_WRAP);

  burst_fixed :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.burst == BURST_FIXED);

  burst_narrow :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.size < 3'd5);

  burst_unaligned :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && (ax.addr & size_mask) != '0);

  burst_one_beat :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.len == 8'd0);

  burst_256_beats :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.len == 8'd255);

  // Bursts of more than one chunk
  burst_split :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.burst == BURST_INCR && ax_bytes > BYTES_W'(CHUNK_BYTES));

  burst_wrap_long :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (aw_fire || ar_fire) && ax.burst == BURST_WRAP && ax_bytes > BYTES_W'(CHUNK_BYTES));

  write_partial_strobe :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      w_fire && tile_ni_axi_req.w.strb != '1 && tile_ni_axi_req.w.strb != '0);

  // Response codes
  read_decerr :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      r_fire && ni_tile_axi_rsp.r.resp == RESP_DECERR);

  write_decerr :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      b_fire && ni_tile_axi_rsp.b.resp == RESP_DECERR);

  response_slverr :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (r_fire && ni_tile_axi_rsp.r.resp == RESP_SLVERR) ||
      (b_fire && ni_tile_axi_rsp.b.resp == RESP_SLVERR));

  write_exokay :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      b_fire && ni_tile_axi_rsp.b.resp == RESP_EXOKAY);

  // Firewall events
  firewall_write :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_regs_err.valid && ni_regs_err.kind == ERR_FIREWALL_WRITE);

  firewall_read :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_regs_err.valid && ni_regs_err.kind == ERR_FIREWALL_READ);

  // Write chunk refused after an earlier chunk of the same ID was sent
  firewall_write_later_chunk :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_regs_err.valid && ni_regs_err.kind == ERR_FIREWALL_WRITE &&
      write_sent_q[ni_regs_err.axi_id]);

  firewall_refused_unprogrammed :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_regs_err.valid && no_region &&
      (ni_regs_err.kind == ERR_FIREWALL_READ || ni_regs_err.kind == ERR_FIREWALL_WRITE));

  // Same-ID read data from a target ahead of an older read to another target
  same_id_read_reversed :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) read_reversed_q);

  // Drain status
  drain_set :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !ni_regs_drain_busy ##1 ni_regs_drain_busy);

  drain_cleared :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_regs_drain_busy ##1 !ni_regs_drain_busy);

  // Tile reset with a transaction on the port
  initiator_reset_midtraffic :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (tile_ni_axi_req.ar_valid || tile_ni_axi_req.aw_valid || ni_tile_axi_rsp.r_valid ||
       ni_tile_axi_rsp.b_valid) ##1 !tile_rst_sync_n);

  // Tile reset with a request held by its regulator, or a write whose data has not started
  initiator_reset_regulator_held :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      tile_rst_sync_n && (reg_wait & ~reg_pass) != '0 ##1 !tile_rst_sync_n);

  initiator_reset_write_without_data :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      tile_rst_sync_n && write_without_data ##1 !tile_rst_sync_n);

endmodule

bind wp_ni_init wp_cover_ni_init u_cover_points (
    .clk_noc           (clk_noc),
    .rst_noc_n         (rst_noc_n),
    .tile_rst_sync_n   (tile_rst_sync_n),
    .tile_ni_axi_req   (tile_ni_axi_req),
    .ni_tile_axi_rsp   (ni_tile_axi_rsp),
    .ni_regs_drain_busy(ni_regs_drain_busy),
    .ni_regs_err       (ni_regs_err),
    .regs_ni_fw        (regs_ni_fw),
    .ni_node_req_valid (ni_node_req_valid),
    .ni_node_req_flit  (ni_node_req_flit),
    .node_ni_req_ready (node_ni_req_ready),
    .node_ni_rsp_valid (node_ni_rsp_valid),
    .node_ni_rsp_flit  (node_ni_rsp_flit),
    .ni_node_rsp_ready (ni_node_rsp_ready),
    .reg_wait          (reg_wait),
    .reg_pass          (reg_pass)
);
