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

endmodule
