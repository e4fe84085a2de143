// Node attachment

module wp_node #(
    parameter int unsigned MESH_X = 6,
    parameter int unsigned MESH_Y = 6,
    parameter wp_pkg::node_table_t NODE_TABLE = wp_pkg::default_node_table(MESH_X, MESH_Y, 1'b0),
    parameter wp_pkg::node_kind_e NODE_KIND = wp_pkg::KIND_COMPUTE,
    parameter bit HAS_REGULATORS = 1'b1,
    parameter bit HAS_CDC = 1'b1
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input wp_pkg::node_t node_id,
    input logic tile_clk,
    input logic tile_rst_n,

    input  wp_axi_pkg::ini256_req_t ini_wide_req,
    output wp_axi_pkg::ini256_rsp_t ini_wide_rsp,
    input  wp_axi_pkg::ini64_req_t  ini_narrow_req,
    output wp_axi_pkg::ini64_rsp_t  ini_narrow_rsp,
    output wp_axi_pkg::tgt256_req_t tgt_wide_req,
    input  wp_axi_pkg::tgt256_rsp_t tgt_wide_rsp,
    output wp_axi_pkg::tgt64_req_t  tgt_narrow_req,
    input  wp_axi_pkg::tgt64_rsp_t  tgt_narrow_rsp,

    output wp_pkg::link_t                       node_rtr_flit,
    input  logic          [wp_pkg::NUM_VCS-1:0] rtr_node_credit,
    input  wp_pkg::link_t                       rtr_node_flit,
    output logic          [wp_pkg::NUM_VCS-1:0] node_rtr_credit,

    input  wp_pkg::ini_cfg_t   regs_ni_cfg,
    input  wp_pkg::fw_cfg_t    regs_ni_fw,
    input  logic               regs_ni_fw_written,
    output logic               ni_regs_drain_busy,
    output wp_pkg::err_event_t ni_regs_err,
    output wp_pkg::ini_stat_t  ni_regs_stat,
    input  wp_pkg::tgt_cfg_t   regs_tgt_cfg,
    input  logic               regs_tgt_fence_clear,
    output logic               tgt_regs_fenced
);

  localparam wp_pkg::node_kind_e KIND = NODE_KIND;
  localparam bit HAS_INITIATOR = wp_pkg::kind_has_initiator(KIND);
  localparam bit HAS_TARGET = wp_pkg::kind_has_target(KIND);
  localparam bit IS_NARROW = wp_pkg::kind_is_narrow(KIND);
  localparam int unsigned RD_ENTRIES = (KIND == wp_pkg::KIND_HBM) ? 64 : 16;
  localparam int unsigned WR_ENTRIES = (KIND == wp_pkg::KIND_HBM) ? 32 : 16;
  localparam int unsigned NUM_CLASSES = wp_pkg::NUM_CLASSES;

  logic rst_node_n;

  // Release the node from a stage of its own
  wp_rst_stage u_rst_stage (
      .clk        (clk_noc),
      .rst_async_n(rst_noc_n),
      .rst_stage_n(rst_node_n)
  );

  // Flit streams between the node and its interfaces
  logic [NUM_CLASSES-1:0] init_node_req_valid;
  wp_pkg::flit_t [NUM_CLASSES-1:0] init_node_req_flit;
  logic [NUM_CLASSES-1:0] node_init_req_ready;
  logic [NUM_CLASSES-1:0] node_init_rsp_valid;
  wp_pkg::flit_t [NUM_CLASSES-1:0] node_init_rsp_flit;
  logic [NUM_CLASSES-1:0] init_node_rsp_ready;
  logic [NUM_CLASSES-1:0] node_targ_req_valid;
  wp_pkg::flit_t [NUM_CLASSES-1:0] node_targ_req_flit;
  logic [NUM_CLASSES-1:0] targ_node_req_ready;
  logic [NUM_CLASSES-1:0] targ_node_rsp_valid;
  wp_pkg::flit_t [NUM_CLASSES-1:0] targ_node_rsp_flit;
  logic [NUM_CLASSES-1:0] node_targ_rsp_ready;

  // Network-side AXI ports of the interfaces
  wp_axi_pkg::ini256_req_t tile_ni_ini_req;
  wp_axi_pkg::ini256_rsp_t ni_tile_ini_rsp;
  wp_axi_pkg::tgt256_req_t ni_tile_tgt_req;
  wp_axi_pkg::tgt256_rsp_t tile_ni_tgt_rsp;
  logic ini_tile_rst_sync_n;
  logic tgt_tile_rst_sync_n;
  wp_axi_pkg::handshake_t tgt_count_port;

  // Port fence handshake of the target interface
  logic ni_port_fence;
  logic port_ni_fenced;
  logic port_ni_idle;

  // Local port of the router
  if (KIND == wp_pkg::KIND_NONE) begin : g_idle
    logic unused_local;

    assign node_rtr_flit = '0;
    assign node_rtr_credit = '0;
    assign init_node_req_valid = '0;
    assign init_node_req_flit = '0;
    assign init_node_rsp_ready = '0;
    assign node_init_req_ready = '0;
    assign node_init_rsp_valid = '0;
    assign node_init_rsp_flit = '0;
    assign targ_node_rsp_valid = '0;
    assign targ_node_rsp_flit = '0;
    assign targ_node_req_ready = '0;
    assign node_targ_rsp_ready = '0;
    assign node_targ_req_valid = '0;
    assign node_targ_req_flit = '0;
    assign unused_local = ^{rtr_node_credit, rtr_node_flit};
  end else begin : g_local
    wp_node_eject u_eject (
        .clk_noc            (clk_noc),
        .rst_noc_n          (rst_node_n),
        .rtr_node_flit      (rtr_node_flit),
        .node_rtr_credit    (node_rtr_credit),
        .node_targ_req_valid(node_targ_req_valid),
        .node_targ_req_flit (node_targ_req_flit),
        .targ_node_req_ready(targ_node_req_ready),
        .node_init_rsp_valid(node_init_rsp_valid),
        .node_init_rsp_flit (node_init_rsp_flit),
        .init_node_rsp_ready(init_node_rsp_ready)
    );

    wp_node_inject u_inject (
        .clk_noc            (clk_noc),
        .rst_noc_n          (rst_node_n),
        .init_node_req_valid(init_node_req_valid),
        .init_node_req_flit (init_node_req_flit),
        .node_init_req_ready(node_init_req_ready),
        .targ_node_rsp_valid(targ_node_rsp_valid),
        .targ_node_rsp_flit (targ_node_rsp_flit),
        .node_targ_rsp_ready(node_targ_rsp_ready),
        .node_rtr_flit      (node_rtr_flit),
        .rtr_node_credit    (rtr_node_credit)
    );
  end

  // Initiator interface
  if (HAS_INITIATOR) begin : g_init
    wp_ni_init #(
        .MESH_X        (MESH_X),
        .MESH_Y        (MESH_Y),
        .NODE_TABLE    (NODE_TABLE),
        .HAS_REGULATORS(HAS_REGULATORS)
    ) u_ni_init (
        .clk_noc           (clk_noc),
        .rst_noc_n         (rst_node_n),
        .node_id           (node_id),
        .tile_rst_sync_n   (ini_tile_rst_sync_n),
        .tile_ni_axi_req   (tile_ni_ini_req),
        .ni_tile_axi_rsp   (ni_tile_ini_rsp),
        .ni_node_req_valid (init_node_req_valid),
        .ni_node_req_flit  (init_node_req_flit),
        .node_ni_req_ready (node_init_req_ready),
        .node_ni_rsp_valid (node_init_rsp_valid),
        .node_ni_rsp_flit  (node_init_rsp_flit),
        .ni_node_rsp_ready (init_node_rsp_ready),
        .regs_ni_cfg       (regs_ni_cfg),
        .regs_ni_fw        (regs_ni_fw),
        .regs_ni_fw_written(regs_ni_fw_written),
        .ni_regs_drain_busy(ni_regs_drain_busy),
        .ni_regs_err       (ni_regs_err),
        .ni_regs_stat      (ni_regs_stat)
    );
  end else begin : g_no_init
    logic unused_init;

    if (KIND != wp_pkg::KIND_NONE) begin : g_sink
      assign init_node_req_valid = '0;
      assign init_node_req_flit  = '0;
      assign init_node_rsp_ready = '0;
    end

    assign tile_ni_ini_req = '0;
    assign ni_tile_ini_rsp = '0;
    assign ini_tile_rst_sync_n = 1'b0;
    assign ni_regs_drain_busy = 1'b0;
    assign ni_regs_err = '0;
    assign ni_regs_stat = '0;
    assign unused_init = ^{
        regs_ni_cfg,
        regs_ni_fw,
        regs_ni_fw_written,
        node_init_req_ready,
        node_init_rsp_valid,
        node_init_rsp_flit,
        tile_ni_ini_req,
        ni_tile_ini_rsp,
        ini_tile_rst_sync_n
    };
  end

  // Target interface
  if (HAS_TARGET) begin : g_targ
    wp_ni_targ #(
        .MESH_X    (MESH_X),
        .MESH_Y    (MESH_Y),
        .NODE_TABLE(NODE_TABLE),
        .RD_ENTRIES(RD_ENTRIES),
        .WR_ENTRIES(WR_ENTRIES)
    ) u_ni_targ (
        .clk_noc            (clk_noc),
        .rst_noc_n          (rst_node_n),
        .node_id            (node_id),
        .tile_rst_sync_n    (tgt_tile_rst_sync_n),
        .ni_tile_axi_req    (ni_tile_tgt_req),
        .tile_ni_axi_rsp    (tile_ni_tgt_rsp),
        .node_ni_count_port (tgt_count_port),
        .node_ni_req_valid  (node_targ_req_valid),
        .node_ni_req_flit   (node_targ_req_flit),
        .ni_node_req_ready  (targ_node_req_ready),
        .ni_node_rsp_valid  (targ_node_rsp_valid),
        .ni_node_rsp_flit   (targ_node_rsp_flit),
        .node_ni_rsp_ready  (node_targ_rsp_ready),
        .regs_ni_cfg        (regs_tgt_cfg),
        .regs_ni_fence_clear(regs_tgt_fence_clear),
        .ni_regs_fenced     (tgt_regs_fenced),
        .ni_port_fence      (ni_port_fence),
        .port_ni_fenced     (port_ni_fenced),
        .port_ni_idle       (port_ni_idle)
    );
  end else begin : g_no_targ
    logic unused_targ;

    assign ni_tile_tgt_req = '0;
    assign tile_ni_tgt_rsp = '0;
    assign tgt_tile_rst_sync_n = 1'b0;
    assign tgt_regs_fenced = 1'b0;
    assign ni_port_fence = 1'b0;
    assign port_ni_fenced = 1'b0;
    assign port_ni_idle = 1'b1;
    assign unused_targ = ^{
        regs_tgt_cfg,
        regs_tgt_fence_clear,
        ni_tile_tgt_req,
        tile_ni_tgt_rsp,
        tgt_tile_rst_sync_n,
        ni_port_fence,
        tgt_count_port
    };
  end

  // Network-side narrow ports of a peripheral node
  wp_axi_pkg::ini64_req_t tile_dwc_ini_req;
  wp_axi_pkg::ini64_rsp_t dwc_tile_ini_rsp;
  wp_axi_pkg::tgt64_req_t dwc_tile_tgt_req;
  wp_axi_pkg::tgt64_rsp_t tile_dwc_tgt_rsp;
  logic direct_tile_rst_sync_n;
  logic direct_tile_live;
  logic direct_port_enable;
  logic tile_side_rst_n;

  // The network reset also clears the tile half of every crossing, so the tile ports close
  // at once. The crossing releases it again on the tile clock.
  assign tile_side_rst_n = tile_rst_n && rst_node_n;

  // Tile reset in the synchronous build
  if (HAS_CDC) begin : g_async
    logic unused_direct;

    assign direct_tile_rst_sync_n = 1'b0;
    assign direct_tile_live = 1'b0;
    assign direct_port_enable = 1'b0;
    assign unused_direct = ^{direct_tile_rst_sync_n, direct_tile_live, direct_port_enable};
  end else begin : g_sync
    logic unused_tile_clk;

    wp_rst_sync u_tile_rst_sync (
        .clk        (clk_noc),
        .rst_async_n(tile_rst_n),
        .rst_sync_n (direct_tile_rst_sync_n)
    );

    // Synchronize the assertion too, because the output above falls with the raw input and
    // flops that sample it could split one handshake. Logic behind the ports sees the tile
    // reset only through these flops, as the crossing gives it in the asynchronous build.
    wp_sync #(
        .WIDTH(1),
        .STAGES(2),
        .RESET_VALUE(1'b0)
    ) u_tile_live_sync (
        .clk       (clk_noc),
        .rst_n     (rst_node_n),
        .data_async(direct_tile_rst_sync_n),
        .data_sync (direct_tile_live)
    );

    // Close the port outputs at once in either reset, and open them with the interfaces
    assign direct_port_enable = rst_node_n && direct_tile_rst_sync_n && direct_tile_live;
    assign unused_tile_clk = ^{tile_clk, tile_side_rst_n};
  end

  // Wide initiator port
  if (HAS_INITIATOR && !IS_NARROW) begin : g_ini_wide
    wp_node_ini_port #(
        .req_t  (wp_axi_pkg::ini256_req_t),
        .rsp_t  (wp_axi_pkg::ini256_rsp_t),
        .HAS_CDC(HAS_CDC)
    ) u_ini_port (
        .clk_noc           (clk_noc),
        .rst_noc_n         (rst_node_n),
        .tile_clk          (tile_clk),
        .tile_side_rst_n   (tile_side_rst_n),
        .direct_tile_live  (direct_tile_live),
        .direct_port_enable(direct_port_enable),
        .ini_req           (ini_wide_req),
        .ini_rsp           (ini_wide_rsp),
        .tile_net_req      (tile_ni_ini_req),
        .net_tile_rsp      (ni_tile_ini_rsp),
        .tile_rst_sync_n   (ini_tile_rst_sync_n)
    );
  end else begin : g_no_ini_wide
    logic unused_ini_wide;

    assign ini_wide_rsp = '0;
    assign unused_ini_wide = ^ini_wide_req;
  end

  // Narrow initiator port
  if (HAS_INITIATOR && IS_NARROW) begin : g_ini_narrow
    wp_node_ini_port #(
        .req_t  (wp_axi_pkg::ini64_req_t),
        .rsp_t  (wp_axi_pkg::ini64_rsp_t),
        .HAS_CDC(HAS_CDC)
    ) u_ini_port (
        .clk_noc           (clk_noc),
        .rst_noc_n         (rst_node_n),
        .tile_clk          (tile_clk),
        .tile_side_rst_n   (tile_side_rst_n),
        .direct_tile_live  (direct_tile_live),
        .direct_port_enable(direct_port_enable),
        .ini_req           (ini_narrow_req),
        .ini_rsp           (ini_narrow_rsp),
        .tile_net_req      (tile_dwc_ini_req),
        .net_tile_rsp      (dwc_tile_ini_rsp),
        .tile_rst_sync_n   (ini_tile_rst_sync_n)
    );
  end else begin : g_no_ini_narrow
    logic unused_ini_narrow;

    assign ini_narrow_rsp = '0;
    assign tile_dwc_ini_req = '0;
    assign dwc_tile_ini_rsp = '0;
    assign unused_ini_narrow = ^{ini_narrow_req, tile_dwc_ini_req, dwc_tile_ini_rsp};
  end

  // Wide target port
  if (HAS_TARGET && !IS_NARROW) begin : g_tgt_wide
    wp_node_tgt_port #(
        .req_t  (wp_axi_pkg::tgt256_req_t),
        .rsp_t  (wp_axi_pkg::tgt256_rsp_t),
        .HAS_CDC(HAS_CDC)
    ) u_tgt_port (
        .clk_noc           (clk_noc),
        .rst_noc_n         (rst_node_n),
        .tile_clk          (tile_clk),
        .tile_side_rst_n   (tile_side_rst_n),
        .direct_tile_live  (direct_tile_live),
        .direct_port_enable(direct_port_enable),
        .net_tile_req      (ni_tile_tgt_req),
        .tile_net_rsp      (tile_ni_tgt_rsp),
        .net_port_idle     (1'b1),
        .tile_rst_sync_n   (tgt_tile_rst_sync_n),
        .ni_port_fence     (ni_port_fence),
        .port_ni_fenced    (port_ni_fenced),
        .port_ni_idle      (port_ni_idle),
        .tgt_req           (tgt_wide_req),
        .tgt_rsp           (tgt_wide_rsp)
    );
  end else begin : g_no_tgt_wide
    logic unused_tgt_wide;

    assign tgt_wide_req = '0;
    assign unused_tgt_wide = ^tgt_wide_rsp;
  end

  // Narrow target port
  if (HAS_TARGET && IS_NARROW) begin : g_tgt_narrow
    logic dwc_idle;

    // The width converter has handed on every request when it presents no AR or AW
    assign dwc_idle = !dwc_tile_tgt_req.ar_valid && !dwc_tile_tgt_req.aw_valid;

    wp_node_tgt_port #(
        .req_t  (wp_axi_pkg::tgt64_req_t),
        .rsp_t  (wp_axi_pkg::tgt64_rsp_t),
        .HAS_CDC(HAS_CDC)
    ) u_tgt_port (
        .clk_noc           (clk_noc),
        .rst_noc_n         (rst_node_n),
        .tile_clk          (tile_clk),
        .tile_side_rst_n   (tile_side_rst_n),
        .direct_tile_live  (direct_tile_live),
        .direct_port_enable(direct_port_enable),
        .net_tile_req      (dwc_tile_tgt_req),
        .tile_net_rsp      (tile_dwc_tgt_rsp),
        .net_port_idle     (dwc_idle),
        .tile_rst_sync_n   (tgt_tile_rst_sync_n),
        .ni_port_fence     (ni_port_fence),
        .port_ni_fenced    (port_ni_fenced),
        .port_ni_idle      (port_ni_idle),
        .tgt_req           (tgt_narrow_req),
        .tgt_rsp           (tgt_narrow_rsp)
    );
  end else begin : g_no_tgt_narrow
    logic unused_tgt_narrow;

    assign tgt_narrow_req = '0;
    assign dwc_tile_tgt_req = '0;
    assign tile_dwc_tgt_rsp = '0;
    assign unused_tgt_narrow = ^{tgt_narrow_rsp, dwc_tile_tgt_req, tile_dwc_tgt_rsp};
  end

  // Width converter of a peripheral node, each direction reset with its own interface
  if (IS_NARROW) begin : g_dwc
    logic dwc_ini_rst_n;
    logic dwc_tgt_rst_n;

    assign dwc_ini_rst_n = rst_node_n && ini_tile_rst_sync_n;
    assign dwc_tgt_rst_n = rst_node_n && tgt_tile_rst_sync_n;

    wp_axi_dwc u_dwc (
        .clk_noc         (clk_noc),
        .rst_ini_n       (dwc_ini_rst_n),
        .rst_tgt_n       (dwc_tgt_rst_n),
        .tile_dwc_ini_req(tile_dwc_ini_req),
        .dwc_tile_ini_rsp(dwc_tile_ini_rsp),
        .dwc_ni_ini_req  (tile_ni_ini_req),
        .ni_dwc_ini_rsp  (ni_tile_ini_rsp),
        .ni_dwc_tgt_req  (ni_tile_tgt_req),
        .dwc_ni_tgt_rsp  (tile_ni_tgt_rsp),
        .dwc_tile_tgt_req(dwc_tile_tgt_req),
        .tile_dwc_tgt_rsp(tile_dwc_tgt_rsp)
    );
  end

  // Fence counts of a peripheral node watch the 64-bit side of the converter, where every beat
  // that the subordinate takes or returns shows
  if (HAS_TARGET && IS_NARROW) begin : g_count_narrow
    assign tgt_count_port = '{
            aw_valid: dwc_tile_tgt_req.aw_valid,
            aw_ready: tile_dwc_tgt_rsp.aw_ready,
            w_valid: dwc_tile_tgt_req.w_valid,
            w_ready: tile_dwc_tgt_rsp.w_ready,
            b_valid: tile_dwc_tgt_rsp.b_valid,
            b_ready: dwc_tile_tgt_req.b_ready,
            ar_valid: dwc_tile_tgt_req.ar_valid,
            ar_ready: tile_dwc_tgt_rsp.ar_ready,
            r_valid: tile_dwc_tgt_rsp.r_valid,
            r_ready: dwc_tile_tgt_req.r_ready
        };
  end else begin : g_count_wide
    assign tgt_count_port = '{
            aw_valid: ni_tile_tgt_req.aw_valid,
            aw_ready: tile_ni_tgt_rsp.aw_ready,
            w_valid: ni_tile_tgt_req.w_valid,
            w_ready: tile_ni_tgt_rsp.w_ready,
            b_valid: tile_ni_tgt_rsp.b_valid,
            b_ready: ni_tile_tgt_req.b_ready,
            ar_valid: ni_tile_tgt_req.ar_valid,
            ar_ready: tile_ni_tgt_rsp.ar_ready,
            r_valid: tile_ni_tgt_rsp.r_valid,
            r_ready: ni_tile_tgt_req.r_ready
        };
  end

endmodule
