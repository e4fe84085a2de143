// Packet injection of one traffic class

module wp_ni_init_inject
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
#(
    parameter traffic_class_e CLASS = CLASS_LATENCY
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input node_t node_id,
    input logic halt,
    input fw_cfg_t fw_cfg,
    input logic [TENANT_W-1:0] tenant,
    input logic [TIME_W-1:0] time_now,

    // Regulator of this class
    input  logic                 reg_pass,
    input  logic [URGENCY_W-1:0] reg_urgency,
    output logic                 reg_wait,
    output logic                 reg_spend,
    output logic [  BYTES_W-1:0] reg_bytes,
    output logic                 reg_hold,

    // Read chunks
    input  logic                       rd_valid,
    input  rd_chunk_t                  rd_chunk,
    output logic                       rd_ready,
    input  logic      [RD_ENTRIES-1:0] rd_fw_logged,

    // Write chunk at the head of the write buffer, data flits one cycle after the read
    input  logic                        wr_valid,
    input  wr_chunk_t                   wr_chunk,
    input  logic      [     SIDE_W-1:0] wr_strb,
    output logic                        wr_ready,
    input  logic      [ WR_ENTRIES-1:0] wr_fw_failed,
    output logic                        wr_data_read,
    output flit_idx_t                   wr_data_flit,
    input  logic      [FLIT_DATA_W-1:0] wr_data,

    // Flit stream toward the node
    output logic  out_valid,
    output flit_t out_flit,
    input  logic  out_ready,

    // Read events
    output logic          rd_offer_valid,
    output slot_t         rd_offer_slot,
    output logic          rd_local_valid,
    output slot_t         rd_local_slot,
    output logic    [1:0] rd_local_resp,
    output logic          rd_fw_log_valid,
    output rd_idx_t       rd_fw_log_entry,
    output logic          rd_sent_valid,
    output rd_idx_t       rd_sent_entry,

    // Write events
    output logic          wr_offer_valid,
    output wr_idx_t       wr_offer_entry,
    output logic          wr_drop_valid,
    output wr_idx_t       wr_drop_entry,
    output logic    [1:0] wr_drop_resp,
    output logic          wr_fail_valid,

    // Firewall errors
    output logic       err_valid,
    output err_event_t err_event,
    input  logic       err_ready,

    output logic busy
);

  localparam vc_t RequestVc = vc_of(CLASS, MSG_REQUEST);

  logic out_valid_q;
  flit_t out_flit_q;
  logic [DATA_FLITS_W-1:0] body_left_q;
  flit_idx_t body_flit_q;
  logic prefer_write_q;

  logic load;
  logic in_body;
  logic free;
  logic rd_allowed;
  logic wr_allowed;
  logic choose_wr;
  logic pick_wr;
  logic pick_rd;

  // Hold chunks that would enter the mesh until the regulator passes them. A chunk the firewall
  // refuses is only known at loading, so it waits like the others and then spends nothing.
  assign rd_allowed = rd_valid && (reg_pass || rd_chunk.decode_err);
  assign wr_allowed = wr_valid && (reg_pass || wr_chunk.decode_err || wr_fw_failed[wr_chunk.entry]);

  assign load = !out_valid_q || out_ready;
  assign in_body = (body_left_q != '0);
  assign free = load && !in_body && !halt;

  // Choose between the candidates before the slot frees, because the node grant reaches
  // out_ready late in the cycle and may only qualify the pick
  assign choose_wr = wr_allowed && (!rd_allowed || prefer_write_q);
  assign pick_wr = free && choose_wr;
  assign pick_rd = free && rd_allowed && !choose_wr;

  // Check both candidates against the regions in force now. The write buffer head settles late,
  // so each candidate has its own check rather than one check behind the choice.
  logic rd_fw_pass;
  logic wr_fw_pass;

  wp_ni_init_fw rd_fw_i (
      .fw_cfg(fw_cfg),
      .page  (rd_chunk.ax.addr[ADDR_W-1:PAGE_SHIFT]),
      .tenant(tenant),
      .write (1'b0),
      .pass  (rd_fw_pass)
  );

  wp_ni_init_fw wr_fw_i (
      .fw_cfg(fw_cfg),
      .page  (wr_chunk.ax.addr[ADDR_W-1:PAGE_SHIFT]),
      .tenant(tenant),
      .write (1'b1),
      .pass  (wr_fw_pass)
  );

  // Read decision
  logic rd_need_log;
  logic rd_go;
  logic rd_fail;

  assign rd_fail = rd_chunk.decode_err || !rd_fw_pass;
  assign rd_need_log = !rd_chunk.decode_err && !rd_fw_pass && !rd_fw_logged[rd_chunk.entry];
  assign rd_go = pick_rd && (!rd_need_log || err_ready);

  assign rd_ready = rd_go;
  assign rd_offer_valid = rd_go && !rd_fail;
  assign rd_offer_slot = rd_chunk.slot;
  assign rd_local_valid = rd_go && rd_fail;
  assign rd_local_slot = rd_chunk.slot;
  assign rd_local_resp = rd_chunk.decode_err ? wp_axi_pkg::RESP_DECERR : wp_axi_pkg::RESP_SLVERR;
  assign rd_fw_log_valid = rd_go && rd_need_log;
  assign rd_fw_log_entry = rd_chunk.entry;
  assign rd_sent_valid = rd_go && rd_chunk.last;
  assign rd_sent_entry = rd_chunk.entry;

  // Write decision; later chunks of a refused write are dropped without a new log
  logic wr_need_log;
  logic wr_go;
  logic wr_fail;
  logic wr_tail_load;

  assign wr_fail = wr_chunk.decode_err || wr_fw_failed[wr_chunk.entry] || !wr_fw_pass;
  assign wr_need_log = !wr_chunk.decode_err && !wr_fw_failed[wr_chunk.entry] && !wr_fw_pass;
  assign wr_go = pick_wr && (!wr_need_log || err_ready);

  assign wr_offer_valid = wr_go && !wr_fail;
  assign wr_offer_entry = wr_chunk.entry;
  assign wr_drop_valid = wr_go && wr_fail;
  assign wr_drop_entry = wr_chunk.entry;
  assign wr_drop_resp = wr_chunk.decode_err ? wp_axi_pkg::RESP_DECERR : wp_axi_pkg::RESP_SLVERR;
  assign wr_fail_valid = wr_go && wr_need_log;
  assign wr_tail_load = load && in_body && (body_left_q == DATA_FLITS_W'(1));
  assign wr_ready = wr_drop_valid || wr_tail_load;

  // Select the error event and the regulator cost by the candidate that a log or a spend can
  // come from. Both need reg_pass and a waiting candidate, and then choose_wr reduces to this
  // select, which leaves the late lookup of wr_fw_failed off both outputs.
  logic event_wr;

  assign event_wr = prefer_write_q ? wr_valid : !rd_valid;

  always_comb begin
    err_event = '0;
    err_event.valid = 1'b1;
    err_event.tenant = tenant;
    if (event_wr) begin
      err_event.kind   = ERR_FIREWALL_WRITE;
      err_event.addr   = wr_chunk.ax.addr;
      err_event.axi_id = wr_chunk.ax.id;
    end else begin
      err_event.kind   = ERR_FIREWALL_READ;
      err_event.addr   = rd_chunk.ax.addr;
      err_event.axi_id = rd_chunk.ax.id;
    end
  end
  assign err_valid = rd_fw_log_valid || wr_fail_valid;

  // The class is this stream's own
  logic unused_wr_class;
  assign unused_wr_class = wr_chunk.tclass;

  // Regulator events; a packet spends the bytes its chunk moves as its head is loaded
  logic [BYTES_W:0] rd_bytes;
  logic [BYTES_W:0] wr_bytes;

  assign rd_bytes  = (BYTES_W + 1)'(rd_chunk.ax.len + 8'd1) << rd_chunk.ax.size;
  assign wr_bytes  = (BYTES_W + 1)'(wr_chunk.ax.len + 8'd1) << wr_chunk.ax.size;

  assign reg_wait  = !halt && (rd_valid || (wr_valid && !in_body));
  assign reg_spend = rd_offer_valid || wr_offer_valid;
  assign reg_bytes = BYTES_W'(event_wr ? wr_bytes : rd_bytes);
  assign reg_hold  = free && (rd_valid || wr_valid) && !pick_rd && !pick_wr;

  // Head flits
  head_t rd_head;
  head_t wr_head;

  always_comb begin
    rd_head = '0;
    rd_head.dst = rd_chunk.dst;
    rd_head.src = node_id;
    rd_head.mtype = MSG_RD_REQ;
    rd_head.tclass = CLASS;
    rd_head.urgency = reg_urgency;
    rd_head.tenant = tenant;
    rd_head.tag = TAG_W'(rd_chunk.slot);
    rd_head.axi_id = rd_chunk.ax.id;
    rd_head.addr = rd_chunk.ax.addr;
    rd_head.len = rd_chunk.ax.len;
    rd_head.size = rd_chunk.ax.size;
    rd_head.burst = rd_chunk.ax.burst;
    rd_head.lock = rd_chunk.ax.lock;
    rd_head.cache = rd_chunk.ax.cache;
    rd_head.prot = rd_chunk.ax.prot;
    rd_head.qos = rd_chunk.ax.qos;
    rd_head.data_flits = rd_chunk.data_flits;
    rd_head.inject_time = time_now;

    wr_head = '0;
    wr_head.dst = wr_chunk.dst;
    wr_head.src = node_id;
    wr_head.mtype = MSG_WR_REQ;
    wr_head.tclass = CLASS;
    wr_head.urgency = reg_urgency;
    wr_head.tenant = tenant;
    wr_head.tag = TAG_W'(wr_chunk.entry);
    wr_head.axi_id = wr_chunk.ax.id;
    wr_head.addr = wr_chunk.ax.addr;
    wr_head.len = wr_chunk.ax.len;
    wr_head.size = wr_chunk.ax.size;
    wr_head.burst = wr_chunk.ax.burst;
    wr_head.lock = wr_chunk.ax.lock;
    wr_head.cache = wr_chunk.ax.cache;
    wr_head.prot = wr_chunk.ax.prot;
    wr_head.qos = wr_chunk.ax.qos;
    wr_head.data_flits = wr_chunk.data_flits;
    wr_head.inject_time = time_now;
    wr_head.side = wr_strb;
  end

  // Read the data flit that the next load takes. Flit 0 is read while a write chunk waits,
  // so only the flit count of a body in progress follows the late node grant.
  assign wr_data_read = in_body || wr_valid;
  assign wr_data_flit = !in_body ? '0 : (load ? body_flit_q + 1'b1 : body_flit_q);

  // Output register
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      out_valid_q <= 1'b0;
      body_left_q <= '0;
      body_flit_q <= '0;
      prefer_write_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= in_body || rd_offer_valid || wr_offer_valid;
      end
      if (in_body && load) begin
        body_left_q <= body_left_q - 1'b1;
        body_flit_q <= body_flit_q + 1'b1;
      end else if (wr_offer_valid) begin
        body_left_q <= wr_chunk.data_flits;
        body_flit_q <= '0;
      end
      if (rd_go || wr_go) begin
        prefer_write_q <= rd_go;
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (load) begin
      if (in_body) begin
        out_flit_q <= '{
            vc: RequestVc,
            head: 1'b0,
            tail: (body_left_q == DATA_FLITS_W'(1)),
            payload: wr_data
        };
      end else if (wr_offer_valid) begin
        out_flit_q <= '{
            vc: RequestVc,
            head: 1'b1,
            tail: 1'b0,
            payload: head_to_payload(wr_head)
        };
      end else if (rd_offer_valid) begin
        out_flit_q <= '{
            vc: RequestVc,
            head: 1'b1,
            tail: 1'b1,
            payload: head_to_payload(rd_head)
        };
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_flit = out_flit_q;
  assign busy = out_valid_q || in_body;

endmodule
