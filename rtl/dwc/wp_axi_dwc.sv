// AXI4 width converter of a peripheral node

module wp_axi_dwc #(
    parameter int unsigned STEER_DEPTH = 4,
    parameter int unsigned TRACK_DEPTH = 4
) (
    input logic clk_noc,
    input logic rst_ini_n,
    input logic rst_tgt_n,

    input  wp_axi_pkg::ini64_req_t  tile_dwc_ini_req,
    output wp_axi_pkg::ini64_rsp_t  dwc_tile_ini_rsp,
    output wp_axi_pkg::ini256_req_t dwc_ni_ini_req,
    input  wp_axi_pkg::ini256_rsp_t ni_dwc_ini_rsp,

    input  wp_axi_pkg::tgt256_req_t ni_dwc_tgt_req,
    output wp_axi_pkg::tgt256_rsp_t dwc_ni_tgt_rsp,
    output wp_axi_pkg::tgt64_req_t  dwc_tile_tgt_req,
    input  wp_axi_pkg::tgt64_rsp_t  tile_dwc_tgt_rsp
);

  wp_axi_dwc_up #(
      .STEER_DEPTH(STEER_DEPTH)
  ) u_up (
      .clk_noc     (clk_noc),
      .rst_noc_n   (rst_ini_n),
      .tile_dwc_req(tile_dwc_ini_req),
      .dwc_tile_rsp(dwc_tile_ini_rsp),
      .dwc_ni_req  (dwc_ni_ini_req),
      .ni_dwc_rsp  (ni_dwc_ini_rsp)
  );

  wp_axi_dwc_down #(
      .STEER_DEPTH(STEER_DEPTH),
      .TRACK_DEPTH(TRACK_DEPTH)
  ) u_down (
      .clk_noc     (clk_noc),
      .rst_noc_n   (rst_tgt_n),
      .ni_dwc_req  (ni_dwc_tgt_req),
      .dwc_ni_rsp  (dwc_ni_tgt_rsp),
      .dwc_tile_req(dwc_tile_tgt_req),
      .tile_dwc_rsp(tile_dwc_tgt_rsp)
  );

endmodule
