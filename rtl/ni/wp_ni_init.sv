// Initiator network interface

module wp_ni_init
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2,
    parameter node_table_t NODE_TABLE = default_node_table(MESH_X, MESH_Y, 1'b0),
    parameter bit HAS_REGULATORS = 1'b0
) (
    input logic  clk_noc,
    input logic  rst_noc_n,
    input node_t node_id,
    input logic  tile_rst_sync_n,

    // AXI port of the tile
    input  wp_axi_pkg::ini256_req_t tile_ni_axi_req,
    output wp_axi_pkg::ini256_rsp_t ni_tile_axi_rsp,

    // Request flits toward the node
    output logic  [NUM_CLASSES-1:0] ni_node_req_valid,
    output flit_t [NUM_CLASSES-1:0] ni_node_req_flit,
    input  logic  [NUM_CLASSES-1:0] node_ni_req_ready,

    // Response flits from the node
    input  logic  [NUM_CLASSES-1:0] node_ni_rsp_valid,
    input  flit_t [NUM_CLASSES-1:0] node_ni_rsp_flit,
    output logic  [NUM_CLASSES-1:0] ni_node_rsp_ready,

    // Register block
    input  ini_cfg_t   regs_ni_cfg,
    input  fw_cfg_t    regs_ni_fw,
    input  logic       regs_ni_fw_written,
    output logic       ni_regs_drain_busy,
    output err_event_t ni_regs_err,
    output ini_stat_t  ni_regs_stat
);

  localparam int unsigned NUM_ERR_SOURCES = 4;

  // Network cycle counter
  logic [TIME_W-1:0] time_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // Tile reset: stop, let packets already offered finish, flush, then wait for the release
  typedef enum logic [1:0] {
    PORT_RUN   = 2'd0,
    PORT_DRAIN = 2'd1,
    PORT_HOLD  = 2'd2
  } port_state_e;

  port_state_e port_state_q;
  logic [NUM_CLASSES-1:0] inject_busy;
  logic halt;
  logic flush;
  logic port_open;

  assign halt = (port_state_q == PORT_DRAIN) || !tile_rst_sync_n;
  assign flush = (port_state_q == PORT_DRAIN) && (inject_busy == '0);
  assign port_open = !halt;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      port_state_q <= PORT_RUN;
    end else begin
      case (port_state_q)
        PORT_RUN:   if (!tile_rst_sync_n) port_state_q <= PORT_DRAIN;
        PORT_HOLD:  if (tile_rst_sync_n) port_state_q <= PORT_RUN;
        PORT_DRAIN: if (flush) port_state_q <= PORT_HOLD;
        default:    port_state_q <= PORT_RUN;
      endcase
    end
  end

  // Drain marking covers the pulse cycle and the one after it
  logic fw_written_q;
  logic fw_mark;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      fw_written_q <= 1'b0;
    end else begin
      fw_written_q <= regs_ni_fw_written;
    end
  end
  assign fw_mark = regs_ni_fw_written || fw_written_q;

  // Error sources and their log requests
  logic [NUM_ERR_SOURCES-1:0] err_valid;
  logic [NUM_ERR_SOURCES-1:0] err_ready;
  err_event_t [NUM_ERR_SOURCES-1:0] err_event;

  // Read table
  slot_t alloc_slot;
  logic ar_ready;
  logic rd_req_valid;
  req_t rd_req;
  rd_idx_t rd_req_entry;
  logic rd_req_ready;
  logic alloc_first_valid;
  rd_idx_t alloc_first_entry;
  logic [NUM_CLASSES-1:0] rd_sent_valid;
  rd_idx_t [NUM_CLASSES-1:0] rd_sent_entry;
  logic [2:0] first_filled_valid;
  rd_idx_t [2:0] first_filled_entry;
  logic pick_valid;
  rd_idx_t pick_entry;
  slot_t pick_slot;
  logic [INI_ID_W-1:0] pick_id;
  traffic_class_e pick_class;
  logic [TIME_W-1:0] pick_time;
  logic pick_take;
  logic finish_valid;
  rd_idx_t finish_entry;
  logic [RD_ENTRIES-1:0] rd_fw_logged;
  logic [NUM_CLASSES-1:0] rd_fw_log_valid;
  rd_idx_t [NUM_CLASSES-1:0] rd_fw_log_entry;
  err_event_t rd_err_event;

  wp_ni_rob_rd_table #(
      .NODE_TABLE(NODE_TABLE)
  ) rd_table_i (
      .clk_noc           (clk_noc),
      .rst_noc_n         (rst_noc_n),
      .flush             (flush),
      .halt              (halt),
      .time_now          (time_q),
      .class_threshold   (regs_ni_cfg.class_threshold),
      .ar_valid          (tile_ni_axi_req.ar_valid && port_open),
      .ar                (tile_ni_axi_req.ar),
      .ar_ready          (ar_ready),
      .err_valid         (err_valid[0]),
      .err_event         (rd_err_event),
      .err_ready         (err_ready[0]),
      .req_valid         (rd_req_valid),
      .req               (rd_req),
      .req_entry         (rd_req_entry),
      .req_ready         (rd_req_ready),
      .alloc_first_valid (alloc_first_valid),
      .alloc_first_entry (alloc_first_entry),
      .alloc_first_slot  (alloc_slot),
      .sent_valid        (rd_sent_valid),
      .sent_entry        (rd_sent_entry),
      .first_filled_valid(first_filled_valid),
      .first_filled_entry(first_filled_entry),
      .pick_valid        (pick_valid),
      .pick_entry        (pick_entry),
      .pick_slot         (pick_slot),
      .pick_id           (pick_id),
      .pick_class        (pick_class),
      .pick_time         (pick_time),
      .pick_take         (pick_take),
      .finish_valid      (finish_valid),
      .finish_entry      (finish_entry),
      .fw_logged         (rd_fw_logged),
      .fw_log_set_valid  (rd_fw_log_valid),
      .fw_log_set_entry  (rd_fw_log_entry)
  );

  // Read chunking and slot allocation
  logic alloc_ready;
  logic alloc_valid;
  slot_desc_t alloc_desc;
  logic alloc_first;
  rd_idx_t alloc_owner;
  logic link_valid;
  slot_t link_slot;
  logic [NUM_CLASSES-1:0] rd_chunk_valid;
  rd_chunk_t [NUM_CLASSES-1:0] rd_chunk;
  logic [NUM_CLASSES-1:0] rd_chunk_ready;

  wp_ni_rob_rd_chunk rd_chunk_i (
      .clk_noc          (clk_noc),
      .rst_noc_n        (rst_noc_n),
      .flush            (flush),
      .halt             (halt),
      .req_valid        (rd_req_valid),
      .req              (rd_req),
      .req_entry        (rd_req_entry),
      .req_ready        (rd_req_ready),
      .alloc_ready      (alloc_ready),
      .alloc_slot       (alloc_slot),
      .alloc_valid      (alloc_valid),
      .alloc_desc       (alloc_desc),
      .alloc_first      (alloc_first),
      .alloc_owner      (alloc_owner),
      .link_valid       (link_valid),
      .link_slot        (link_slot),
      .alloc_first_valid(alloc_first_valid),
      .alloc_first_entry(alloc_first_entry),
      .chunk_valid      (rd_chunk_valid),
      .chunk            (rd_chunk),
      .chunk_ready      (rd_chunk_ready)
  );

  // Slot state
  logic [NUM_CLASSES-1:0] rd_offer_valid;
  slot_t [NUM_CLASSES-1:0] rd_offer_slot;
  logic [NUM_CLASSES-1:0] rd_local_valid;
  slot_t [NUM_CLASSES-1:0] rd_local_slot;
  logic [NUM_CLASSES-1:0][1:0] rd_local_resp;
  logic rsp_codes_valid;
  slot_t rsp_codes_slot;
  logic [CODES_W-1:0] rsp_codes;
  logic rsp_fill_valid;
  slot_t rsp_fill_slot;
  logic release_valid;
  slot_t release_slot;
  slot_t state_slot;
  logic state_filled;
  logic state_local;
  logic [1:0] state_local_resp;
  slot_t desc_slot;
  slot_desc_t desc;
  slot_t codes_slot;
  flit_idx_t codes_flit;
  logic [FLIT_CODES_W-1:0] codes;
  logic slots_drain_busy;

  wp_ni_rob_slots slots_i (
      .clk_noc           (clk_noc),
      .rst_noc_n         (rst_noc_n),
      .flush             (flush),
      .fw_mark           (fw_mark),
      .alloc_ready       (alloc_ready),
      .alloc_slot        (alloc_slot),
      .alloc_valid       (alloc_valid),
      .alloc_desc        (alloc_desc),
      .alloc_first       (alloc_first),
      .alloc_owner       (alloc_owner),
      .link_valid        (link_valid),
      .link_slot         (link_slot),
      .offer_valid       (rd_offer_valid),
      .offer_slot        (rd_offer_slot),
      .local_valid       (rd_local_valid),
      .local_slot        (rd_local_slot),
      .local_resp        (rd_local_resp),
      .rsp_codes_valid   (rsp_codes_valid),
      .rsp_codes_slot    (rsp_codes_slot),
      .rsp_codes         (rsp_codes),
      .rsp_fill_valid    (rsp_fill_valid),
      .rsp_fill_slot     (rsp_fill_slot),
      .release_valid     (release_valid),
      .release_slot      (release_slot),
      .state_slot        (state_slot),
      .state_filled      (state_filled),
      .state_local       (state_local),
      .state_local_resp  (state_local_resp),
      .desc_slot         (desc_slot),
      .desc              (desc),
      .codes_slot        (codes_slot),
      .codes_flit        (codes_flit),
      .codes             (codes),
      .first_filled_valid(first_filled_valid),
      .first_filled_entry(first_filled_entry),
      .drain_busy        (slots_drain_busy)
  );

  // Write table
  logic aw_ready;
  logic wr_req_valid;
  req_t wr_req;
  wr_idx_t wr_req_entry;
  logic wr_req_ready;
  logic wr_offer_valid;
  wr_idx_t wr_offer_entry;
  logic wr_drop_valid;
  wr_idx_t wr_drop_entry;
  logic [1:0] wr_drop_resp;
  logic wr_fail_valid;
  logic rsp_wr_valid;
  wr_idx_t rsp_wr_entry;
  logic [1:0] rsp_wr_resp;
  logic b_valid;
  wp_axi_pkg::ini_b_t b;
  traffic_class_e b_class;
  logic [TIME_W-1:0] b_time;
  logic [NUM_CLASSES-1:0] stat_ready;
  logic [WR_ENTRIES-1:0] wr_fw_failed;
  logic wr_drain_busy;
  err_event_t wr_err_event;

  wp_ni_rob_wr_table #(
      .NODE_TABLE(NODE_TABLE)
  ) wr_table_i (
      .clk_noc        (clk_noc),
      .rst_noc_n      (rst_noc_n),
      .flush          (flush),
      .halt           (halt),
      .fw_mark        (fw_mark),
      .time_now       (time_q),
      .class_threshold(regs_ni_cfg.class_threshold),
      .aw_valid       (tile_ni_axi_req.aw_valid && port_open),
      .aw             (tile_ni_axi_req.aw),
      .aw_ready       (aw_ready),
      .err_valid      (err_valid[1]),
      .err_event      (wr_err_event),
      .err_ready      (err_ready[1]),
      .req_valid      (wr_req_valid),
      .req            (wr_req),
      .req_entry      (wr_req_entry),
      .req_ready      (wr_req_ready),
      .offer_valid    (wr_offer_valid),
      .offer_entry    (wr_offer_entry),
      .drop_valid     (wr_drop_valid),
      .drop_entry     (wr_drop_entry),
      .drop_resp      (wr_drop_resp),
      .fail_valid     (wr_fail_valid),
      .fail_entry     (wr_drop_entry),
      .rsp_valid      (rsp_wr_valid),
      .rsp_entry      (rsp_wr_entry),
      .rsp_resp       (rsp_wr_resp),
      .b_valid        (b_valid),
      .b              (b),
      .b_ready        (tile_ni_axi_req.b_ready && port_open),
      .stat_ready     (stat_ready),
      .b_class        (b_class),
      .b_time         (b_time),
      .fw_failed      (wr_fw_failed),
      .drain_busy     (wr_drain_busy)
  );

  // Write buffer
  logic w_ready;
  logic wr_chunk_valid;
  wr_chunk_t wr_chunk;
  logic [SIDE_W-1:0] wr_chunk_strb;
  logic wr_chunk_ready;
  logic wr_data_read;
  flit_idx_t wr_data_flit;
  logic [FLIT_DATA_W-1:0] wr_data;

  wp_ni_init_wbuf wbuf_i (
      .clk_noc    (clk_noc),
      .rst_noc_n  (rst_noc_n),
      .flush      (flush),
      .halt       (halt),
      .req_valid  (wr_req_valid),
      .req        (wr_req),
      .req_entry  (wr_req_entry),
      .req_ready  (wr_req_ready),
      .w_valid    (tile_ni_axi_req.w_valid && port_open),
      .w          (tile_ni_axi_req.w),
      .w_ready    (w_ready),
      .chunk_valid(wr_chunk_valid),
      .chunk      (wr_chunk),
      .chunk_strb (wr_chunk_strb),
      .chunk_ready(wr_chunk_ready),
      .data_read  (wr_data_read),
      .data_flit  (wr_data_flit),
      .data       (wr_data)
  );

  // Injection, one stream per class
  logic [NUM_CLASSES-1:0] inj_wr_ready;
  logic [NUM_CLASSES-1:0] inj_wr_data_read;
  flit_idx_t [NUM_CLASSES-1:0] inj_wr_data_flit;
  logic [NUM_CLASSES-1:0] inj_wr_offer_valid;
  wr_idx_t [NUM_CLASSES-1:0] inj_wr_offer_entry;
  logic [NUM_CLASSES-1:0] inj_wr_drop_valid;
  wr_idx_t [NUM_CLASSES-1:0] inj_wr_drop_entry;
  logic [NUM_CLASSES-1:0][1:0] inj_wr_drop_resp;
  logic [NUM_CLASSES-1:0] inj_wr_fail_valid;
  logic [NUM_CLASSES-1:0] reg_pass;
  logic [NUM_CLASSES-1:0][URGENCY_W-1:0] reg_urgency;
  logic [NUM_CLASSES-1:0] reg_wait;
  logic [NUM_CLASSES-1:0] reg_spend;
  logic [NUM_CLASSES-1:0][BYTES_W-1:0] reg_bytes;
  logic [NUM_CLASSES-1:0] reg_hold;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_inject
    wp_ni_init_inject #(
        .CLASS(traffic_class_e'(c))
    ) inject_i (
        .clk_noc        (clk_noc),
        .rst_noc_n      (rst_noc_n),
        .node_id        (node_id),
        .halt           (halt),
        .fw_cfg         (regs_ni_fw),
        .tenant         (regs_ni_cfg.tenant),
        .time_now       (time_q),
        .reg_pass       (reg_pass[c]),
        .reg_urgency    (reg_urgency[c]),
        .reg_wait       (reg_wait[c]),
        .reg_spend      (reg_spend[c]),
        .reg_bytes      (reg_bytes[c]),
        .reg_hold       (reg_hold[c]),
        .rd_valid       (rd_chunk_valid[c]),
        .rd_chunk       (rd_chunk[c]),
        .rd_ready       (rd_chunk_ready[c]),
        .rd_fw_logged   (rd_fw_logged),
        .wr_valid       (wr_chunk_valid && (wr_chunk.tclass == traffic_class_e'(c))),
        .wr_chunk       (wr_chunk),
        .wr_strb        (wr_chunk_strb),
        .wr_ready       (inj_wr_ready[c]),
        .wr_fw_failed   (wr_fw_failed),
        .wr_data_read   (inj_wr_data_read[c]),
        .wr_data_flit   (inj_wr_data_flit[c]),
        .wr_data        (wr_data),
        .out_valid      (ni_node_req_valid[c]),
        .out_flit       (ni_node_req_flit[c]),
        .out_ready      (node_ni_req_ready[c]),
        .rd_offer_valid (rd_offer_valid[c]),
        .rd_offer_slot  (rd_offer_slot[c]),
        .rd_local_valid (rd_local_valid[c]),
        .rd_local_slot  (rd_local_slot[c]),
        .rd_local_resp  (rd_local_resp[c]),
        .rd_fw_log_valid(rd_fw_log_valid[c]),
        .rd_fw_log_entry(rd_fw_log_entry[c]),
        .rd_sent_valid  (rd_sent_valid[c]),
        .rd_sent_entry  (rd_sent_entry[c]),
        .wr_offer_valid (inj_wr_offer_valid[c]),
        .wr_offer_entry (inj_wr_offer_entry[c]),
        .wr_drop_valid  (inj_wr_drop_valid[c]),
        .wr_drop_entry  (inj_wr_drop_entry[c]),
        .wr_drop_resp   (inj_wr_drop_resp[c]),
        .wr_fail_valid  (inj_wr_fail_valid[c]),
        .err_valid      (err_valid[2+c]),
        .err_event      (err_event[2+c]),
        .err_ready      (err_ready[2+c]),
        .busy           (inject_busy[c])
    );
  end

  // Token-bucket regulators
  if (HAS_REGULATORS) begin : g_regulator
    wp_qos_reg qos_reg_i (
        .clk_noc       (clk_noc),
        .rst_noc_n     (rst_noc_n),
        .regs_reg_cfg  (regs_ni_cfg.bucket),
        .ni_reg_wait   (reg_wait),
        .ni_reg_spend  (reg_spend),
        .ni_reg_bytes  (reg_bytes),
        .reg_ni_pass   (reg_pass),
        .reg_ni_urgency(reg_urgency)
    );
  end else begin : g_no_regulator
    logic unused_regulator;

    assign reg_pass = '1;
    assign reg_urgency = '0;
    assign unused_regulator = ^{regs_ni_cfg.bucket, reg_wait, reg_spend, reg_bytes};
  end

  // Only the stream of the head chunk's class acts on the write buffer
  assign wr_chunk_ready = |inj_wr_ready;
  assign wr_offer_valid = |inj_wr_offer_valid;
  assign wr_offer_entry = inj_wr_offer_valid[1] ? inj_wr_offer_entry[1] : inj_wr_offer_entry[0];
  assign wr_drop_valid  = |inj_wr_drop_valid;
  assign wr_drop_entry  = inj_wr_drop_valid[1] ? inj_wr_drop_entry[1] : inj_wr_drop_entry[0];
  assign wr_drop_resp   = inj_wr_drop_valid[1] ? inj_wr_drop_resp[1] : inj_wr_drop_resp[0];
  assign wr_fail_valid  = |inj_wr_fail_valid;
  assign wr_data_read   = |inj_wr_data_read;
  assign wr_data_flit   = inj_wr_data_read[1] ? inj_wr_data_flit[1] : inj_wr_data_flit[0];

  // Response intake
  logic ram_write;
  logic [RAM_ADDR_W-1:0] ram_write_addr;
  logic [FLIT_DATA_W-1:0] ram_write_data;

  wp_ni_rob_rsp rsp_i (
      .clk_noc    (clk_noc),
      .rst_noc_n  (rst_noc_n),
      .rsp_valid  (node_ni_rsp_valid),
      .rsp_flit   (node_ni_rsp_flit),
      .rsp_ready  (ni_node_rsp_ready),
      .codes_valid(rsp_codes_valid),
      .codes_slot (rsp_codes_slot),
      .codes      (rsp_codes),
      .ram_write  (ram_write),
      .ram_addr   (ram_write_addr),
      .ram_data   (ram_write_data),
      .fill_valid (rsp_fill_valid),
      .fill_slot  (rsp_fill_slot),
      .wr_valid   (rsp_wr_valid),
      .wr_entry   (rsp_wr_entry),
      .wr_resp    (rsp_wr_resp)
  );

  // Data array
  logic ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_addr;
  logic [FLIT_DATA_W-1:0] ram_read_data;

  wp_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(FLIT_DATA_W)
  ) data_ram_i (
      .clk         (clk_noc),
      .write_enable(ram_write),
      .write_addr  (ram_write_addr),
      .write_data  (ram_write_data),
      .read_enable (ram_read),
      .read_addr   (ram_read_addr),
      .read_data   (ram_read_data)
  );

  // R path
  logic r_valid;
  wp_axi_pkg::ini_r256_t r;
  traffic_class_e r_class;
  logic [TIME_W-1:0] r_time;

  wp_ni_rob_rpath rpath_i (
      .clk_noc         (clk_noc),
      .rst_noc_n       (rst_noc_n),
      .flush           (flush),
      .halt            (halt),
      .pick_valid      (pick_valid),
      .pick_entry      (pick_entry),
      .pick_slot       (pick_slot),
      .pick_id         (pick_id),
      .pick_class      (pick_class),
      .pick_time       (pick_time),
      .pick_take       (pick_take),
      .finish_valid    (finish_valid),
      .finish_entry    (finish_entry),
      .state_slot      (state_slot),
      .state_filled    (state_filled),
      .state_local     (state_local),
      .state_local_resp(state_local_resp),
      .desc_slot       (desc_slot),
      .desc            (desc),
      .codes_slot      (codes_slot),
      .codes_flit      (codes_flit),
      .codes           (codes),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .ram_read        (ram_read),
      .ram_addr        (ram_read_addr),
      .ram_data        (ram_read_data),
      .stat_ready      (stat_ready),
      .r_valid         (r_valid),
      .r               (r),
      .r_ready         (tile_ni_axi_req.r_ready && port_open),
      .r_class         (r_class),
      .r_time          (r_time)
  );

  // AXI responses, held low while the port is closed
  always_comb begin
    ni_tile_axi_rsp = '0;
    ni_tile_axi_rsp.ar_ready = ar_ready && port_open;
    ni_tile_axi_rsp.aw_ready = aw_ready && port_open;
    ni_tile_axi_rsp.w_ready = w_ready && port_open;
    ni_tile_axi_rsp.r_valid = r_valid && port_open;
    ni_tile_axi_rsp.r = r;
    ni_tile_axi_rsp.b_valid = b_valid && port_open;
    ni_tile_axi_rsp.b = b;
  end

  // Error log requests, one held per source
  logic [NUM_ERR_SOURCES-1:0] err_pending_q;
  err_event_t err_held_q[NUM_ERR_SOURCES];
  logic [NUM_ERR_SOURCES-1:0] err_grant;
  err_event_t err_out_q;

  always_comb begin
    err_event[0] = rd_err_event;
    err_event[0].tenant = regs_ni_cfg.tenant;
    err_event[1] = wr_err_event;
    err_event[1].tenant = regs_ni_cfg.tenant;
  end
  assign err_ready = ~err_pending_q;

  wp_rr_arbiter #(
      .NUM_REQ(NUM_ERR_SOURCES)
  ) err_arbiter_i (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (err_pending_q),
      .advance(1'b1),
      .grant  (err_grant)
  );

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      err_pending_q <= '0;
      err_out_q <= '0;
    end else begin
      err_pending_q <= (err_pending_q & ~err_grant) | err_valid;
      err_out_q <= '0;
      for (int i = 0; i < NUM_ERR_SOURCES; i++) begin
        if (err_grant[i]) err_out_q <= err_held_q[i];
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    for (int i = 0; i < NUM_ERR_SOURCES; i++) begin
      if (err_valid[i]) err_held_q[i] <= err_event[i];
    end
  end

  assign ni_regs_err = err_out_q;

  // Statistics per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_stat
    wp_ni_init_stat stat_i (
        .clk_noc(clk_noc),
        .rst_noc_n(rst_noc_n),
        .time_now(time_q),
        .read_done (ni_tile_axi_rsp.r_valid && tile_ni_axi_req.r_ready && r.last &&
                    (r_class == traffic_class_e'(c))),
        .read_time(r_time),
        .write_done(ni_tile_axi_rsp.b_valid && tile_ni_axi_req.b_ready &&
                    (b_class == traffic_class_e'(c))),
        .write_time(b_time),
        .stall((ni_node_req_valid[c] && !node_ni_req_ready[c]) || reg_hold[c]),
        .ready(stat_ready[c]),
        .stat(ni_regs_stat[c])
    );
  end

  // Drain status
  logic drain_busy_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      drain_busy_q <= 1'b0;
    end else begin
      drain_busy_q <= slots_drain_busy || wr_drain_busy;
    end
  end
  assign ni_regs_drain_busy = drain_busy_q;

endmodule
