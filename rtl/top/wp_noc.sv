// Woodpecker-NoC top level

module wp_noc #(
    parameter int unsigned MESH_X = 6,
    parameter int unsigned MESH_Y = 6,
    parameter wp_pkg::node_table_t NODE_TABLE = wp_pkg::default_node_table(MESH_X, MESH_Y, 1'b0),
    parameter int unsigned HOP_LIMIT = 4,
    parameter bit HAS_REGULATORS = 1'b1,
    parameter bit HAS_CDC = 1'b1,
    localparam int unsigned NUM_NODES = MESH_X * MESH_Y,
    localparam int unsigned GROUP_INI_WIDE = wp_pkg::group_size(NODE_TABLE, wp_pkg::GROUP_SUB_WIDE),
    localparam int unsigned GROUP_INI_NARROW = wp_pkg::group_size(
        NODE_TABLE, wp_pkg::GROUP_SUB_NARROW
    ),
    localparam int unsigned GROUP_TGT_WIDE = wp_pkg::group_size(NODE_TABLE, wp_pkg::GROUP_MGR_WIDE),
    localparam int unsigned GROUP_TGT_NARROW = wp_pkg::group_size(
        NODE_TABLE, wp_pkg::GROUP_MGR_NARROW
    ),
    localparam int unsigned NUM_INI_WIDE = (GROUP_INI_WIDE > 0) ? GROUP_INI_WIDE : 1,
    localparam int unsigned NUM_INI_NARROW = (GROUP_INI_NARROW > 0) ? GROUP_INI_NARROW : 1,
    localparam int unsigned NUM_TGT_WIDE = (GROUP_TGT_WIDE > 0) ? GROUP_TGT_WIDE : 1,
    localparam int unsigned NUM_TGT_NARROW = (GROUP_TGT_NARROW > 0) ? GROUP_TGT_NARROW : 1
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic [NUM_NODES-1:0] tile_clk,
    input logic [NUM_NODES-1:0] tile_rst_n,

    input  wp_axi_pkg::ini256_req_t [NUM_INI_WIDE-1:0] ini_wide_req,
    output wp_axi_pkg::ini256_rsp_t [NUM_INI_WIDE-1:0] ini_wide_rsp,

    input  wp_axi_pkg::ini64_req_t [NUM_INI_NARROW-1:0] ini_narrow_req,
    output wp_axi_pkg::ini64_rsp_t [NUM_INI_NARROW-1:0] ini_narrow_rsp,

    output wp_axi_pkg::tgt256_req_t [NUM_TGT_WIDE-1:0] tgt_wide_req,
    input  wp_axi_pkg::tgt256_rsp_t [NUM_TGT_WIDE-1:0] tgt_wide_rsp,

    output wp_axi_pkg::tgt64_req_t [NUM_TGT_NARROW-1:0] tgt_narrow_req,
    input  wp_axi_pkg::tgt64_rsp_t [NUM_TGT_NARROW-1:0] tgt_narrow_rsp,

    input  wp_axi_pkg::apb_req_t apb_req,
    output wp_axi_pkg::apb_rsp_t apb_rsp,
    output logic                 irq_error
);

  localparam int unsigned NUM_VCS = wp_pkg::NUM_VCS;

  logic rst_noc_sync_n;

  // Mesh local ports
  wp_pkg::link_t [NUM_NODES-1:0] node_rtr_flit;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] rtr_node_credit;
  wp_pkg::link_t [NUM_NODES-1:0] rtr_node_flit;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] node_rtr_credit;

  // Register block settings and status
  wp_pkg::fw_cfg_t regs_fw_cfg;
  logic regs_fw_written;
  wp_pkg::rtr_cfg_t regs_rtr_cfg;
  wp_pkg::ini_cfg_t [NUM_NODES-1:0] regs_ini_cfg;
  wp_pkg::tgt_cfg_t regs_tgt_cfg;
  logic [NUM_NODES-1:0] regs_tgt_fence_clear;
  logic [NUM_NODES-1:0] ni_regs_drain_busy;
  wp_pkg::err_event_t [NUM_NODES-1:0] ni_regs_err;
  wp_pkg::ini_stat_t [NUM_NODES-1:0] ni_regs_stat;
  logic [NUM_NODES-1:0] tgt_regs_fenced;

  // Release the network reset on the network clock. It drives only the reset stage of each
  // router, node and the register block, which release their flops one cycle later.
  wp_rst_sync u_rst_sync (
      .clk        (clk_noc),
      .rst_async_n(rst_noc_n),
      .rst_sync_n (rst_noc_sync_n)
  );

  wp_mesh #(
      .MESH_X    (MESH_X),
      .MESH_Y    (MESH_Y),
      .NODE_TABLE(NODE_TABLE),
      .HOP_LIMIT (HOP_LIMIT)
  ) u_mesh (
      .clk_noc        (clk_noc),
      .rst_noc_n      (rst_noc_sync_n),
      .regs_rtr_cfg   (regs_rtr_cfg),
      .node_rtr_flit  (node_rtr_flit),
      .rtr_node_credit(rtr_node_credit),
      .rtr_node_flit  (rtr_node_flit),
      .node_rtr_credit(node_rtr_credit)
  );

  wp_regs #(
      .MESH_X        (MESH_X),
      .MESH_Y        (MESH_Y),
      .NODE_TABLE    (NODE_TABLE),
      .HOP_LIMIT     (HOP_LIMIT),
      .HAS_REGULATORS(HAS_REGULATORS),
      .HAS_CDC       (HAS_CDC)
  ) u_regs (
      .clk_noc             (clk_noc),
      .rst_noc_n           (rst_noc_sync_n),
      .apb_regs_req        (apb_req),
      .regs_apb_rsp        (apb_rsp),
      .regs_fw_cfg         (regs_fw_cfg),
      .regs_fw_written     (regs_fw_written),
      .regs_rtr_cfg        (regs_rtr_cfg),
      .regs_ini_cfg        (regs_ini_cfg),
      .regs_tgt_cfg        (regs_tgt_cfg),
      .regs_tgt_fence_clear(regs_tgt_fence_clear),
      .ni_regs_drain_busy  (ni_regs_drain_busy),
      .ni_regs_err         (ni_regs_err),
      .ni_regs_stat        (ni_regs_stat),
      .tgt_regs_fenced     (tgt_regs_fenced),
      .irq_error           (irq_error)
  );

  // One node per router
  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node
    localparam wp_pkg::node_kind_e KIND = NODE_TABLE[node];
    localparam bit IN_INI_WIDE = wp_pkg::kind_in_group(KIND, wp_pkg::GROUP_SUB_WIDE);
    localparam bit IN_INI_NARROW = wp_pkg::kind_in_group(KIND, wp_pkg::GROUP_SUB_NARROW);
    localparam bit IN_TGT_WIDE = wp_pkg::kind_in_group(KIND, wp_pkg::GROUP_MGR_WIDE);
    localparam bit IN_TGT_NARROW = wp_pkg::kind_in_group(KIND, wp_pkg::GROUP_MGR_NARROW);
    localparam int unsigned INI_WIDE_INDEX = wp_pkg::group_index(
        NODE_TABLE, wp_pkg::GROUP_SUB_WIDE, node
    );
    localparam int unsigned INI_NARROW_INDEX = wp_pkg::group_index(
        NODE_TABLE, wp_pkg::GROUP_SUB_NARROW, node
    );
    localparam int unsigned TGT_WIDE_INDEX = wp_pkg::group_index(
        NODE_TABLE, wp_pkg::GROUP_MGR_WIDE, node
    );
    localparam int unsigned TGT_NARROW_INDEX = wp_pkg::group_index(
        NODE_TABLE, wp_pkg::GROUP_MGR_NARROW, node
    );

    wp_axi_pkg::ini256_req_t node_ini_wide_req;
    wp_axi_pkg::ini256_rsp_t node_ini_wide_rsp;
    wp_axi_pkg::ini64_req_t node_ini_narrow_req;
    wp_axi_pkg::ini64_rsp_t node_ini_narrow_rsp;
    wp_axi_pkg::tgt256_req_t node_tgt_wide_req;
    wp_axi_pkg::tgt256_rsp_t node_tgt_wide_rsp;
    wp_axi_pkg::tgt64_req_t node_tgt_narrow_req;
    wp_axi_pkg::tgt64_rsp_t node_tgt_narrow_rsp;
    logic node_drain_busy;
    wp_pkg::err_event_t node_err;
    wp_pkg::ini_stat_t node_stat;

    wp_node #(
        .MESH_X        (MESH_X),
        .MESH_Y        (MESH_Y),
        .NODE_TABLE    (NODE_TABLE),
        .NODE_KIND     (NODE_TABLE[node]),
        .HAS_REGULATORS(HAS_REGULATORS),
        .HAS_CDC       (HAS_CDC)
    ) u_node (
        .clk_noc             (clk_noc),
        .rst_noc_n           (rst_noc_sync_n),
        .node_id             (wp_pkg::node_t'(node)),
        .tile_clk            (tile_clk[node]),
        .tile_rst_n          (tile_rst_n[node]),
        .ini_wide_req        (node_ini_wide_req),
        .ini_wide_rsp        (node_ini_wide_rsp),
        .ini_narrow_req      (node_ini_narrow_req),
        .ini_narrow_rsp      (node_ini_narrow_rsp),
        .tgt_wide_req        (node_tgt_wide_req),
        .tgt_wide_rsp        (node_tgt_wide_rsp),
        .tgt_narrow_req      (node_tgt_narrow_req),
        .tgt_narrow_rsp      (node_tgt_narrow_rsp),
        .node_rtr_flit       (node_rtr_flit[node]),
        .rtr_node_credit     (rtr_node_credit[node]),
        .rtr_node_flit       (rtr_node_flit[node]),
        .node_rtr_credit     (node_rtr_credit[node]),
        .regs_ni_cfg         (regs_ini_cfg[node]),
        .regs_ni_fw          (regs_fw_cfg),
        .regs_ni_fw_written  (regs_fw_written),
        .ni_regs_drain_busy  (node_drain_busy),
        .ni_regs_err         (node_err),
        .ni_regs_stat        (node_stat),
        .regs_tgt_cfg        (regs_tgt_cfg),
        .regs_tgt_fence_clear(regs_tgt_fence_clear[node]),
        .tgt_regs_fenced     (tgt_regs_fenced[node])
    );

    // Register-block inputs of nodes without an initiator read as zero
    if (wp_pkg::kind_has_initiator(KIND)) begin : g_ini_status
      assign ni_regs_drain_busy[node] = node_drain_busy;
      assign ni_regs_err[node] = node_err;
      assign ni_regs_stat[node] = node_stat;
    end else begin : g_no_ini_status
      logic unused_ini_status;

      assign ni_regs_drain_busy[node] = 1'b0;
      assign ni_regs_err[node] = '0;
      assign ni_regs_stat[node] = '0;
      assign unused_ini_status = ^{node_drain_busy, node_err, node_stat};
    end

    // Connect the node to its port groups
    if (IN_INI_WIDE) begin : g_ini_wide
      assign node_ini_wide_req = ini_wide_req[INI_WIDE_INDEX];
      assign ini_wide_rsp[INI_WIDE_INDEX] = node_ini_wide_rsp;
    end else begin : g_no_ini_wide
      logic unused_ini_wide;

      assign node_ini_wide_req = '0;
      assign unused_ini_wide   = ^node_ini_wide_rsp;
    end

    if (IN_INI_NARROW) begin : g_ini_narrow
      assign node_ini_narrow_req = ini_narrow_req[INI_NARROW_INDEX];
      assign ini_narrow_rsp[INI_NARROW_INDEX] = node_ini_narrow_rsp;
    end else begin : g_no_ini_narrow
      logic unused_ini_narrow;

      assign node_ini_narrow_req = '0;
      assign unused_ini_narrow   = ^node_ini_narrow_rsp;
    end

    if (IN_TGT_WIDE) begin : g_tgt_wide
      assign tgt_wide_req[TGT_WIDE_INDEX] = node_tgt_wide_req;
      assign node_tgt_wide_rsp = tgt_wide_rsp[TGT_WIDE_INDEX];
    end else begin : g_no_tgt_wide
      logic unused_tgt_wide;

      assign node_tgt_wide_rsp = '0;
      assign unused_tgt_wide   = ^node_tgt_wide_req;
    end

    if (IN_TGT_NARROW) begin : g_tgt_narrow
      assign tgt_narrow_req[TGT_NARROW_INDEX] = node_tgt_narrow_req;
      assign node_tgt_narrow_rsp = tgt_narrow_rsp[TGT_NARROW_INDEX];
    end else begin : g_no_tgt_narrow
      logic unused_tgt_narrow;

      assign node_tgt_narrow_rsp = '0;
      assign unused_tgt_narrow   = ^node_tgt_narrow_req;
    end
  end

  // Tie off the placeholder element of an empty port group
  if (GROUP_INI_WIDE == 0) begin : g_empty_ini_wide
    logic unused_ini_wide;

    assign ini_wide_rsp = '0;
    assign unused_ini_wide = ^ini_wide_req;
  end

  if (GROUP_INI_NARROW == 0) begin : g_empty_ini_narrow
    logic unused_ini_narrow;

    assign ini_narrow_rsp = '0;
    assign unused_ini_narrow = ^ini_narrow_req;
  end

  if (GROUP_TGT_WIDE == 0) begin : g_empty_tgt_wide
    logic unused_tgt_wide;

    assign tgt_wide_req = '0;
    assign unused_tgt_wide = ^tgt_wide_rsp;
  end

  if (GROUP_TGT_NARROW == 0) begin : g_empty_tgt_narrow
    logic unused_tgt_narrow;

    assign tgt_narrow_req = '0;
    assign unused_tgt_narrow = ^tgt_narrow_rsp;
  end

endmodule
