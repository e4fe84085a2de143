// Width converter toward the 64-bit subordinate

module wp_axi_dwc_down #(
    parameter int unsigned STEER_DEPTH = 4,
    parameter int unsigned TRACK_DEPTH = 4
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input  wp_axi_pkg::tgt256_req_t ni_dwc_req,
    output wp_axi_pkg::tgt256_rsp_t dwc_ni_rsp,

    output wp_axi_pkg::tgt64_req_t dwc_tile_req,
    input  wp_axi_pkg::tgt64_rsp_t tile_dwc_rsp
);

  wp_axi_dwc_down_wr #(
      .STEER_DEPTH(STEER_DEPTH),
      .TRACK_DEPTH(TRACK_DEPTH)
  ) u_write (
      .clk_noc        (clk_noc),
      .rst_noc_n      (rst_noc_n),
      .wide_aw_valid  (ni_dwc_req.aw_valid),
      .wide_aw        (ni_dwc_req.aw),
      .wide_aw_ready  (dwc_ni_rsp.aw_ready),
      .wide_w_valid   (ni_dwc_req.w_valid),
      .wide_w         (ni_dwc_req.w),
      .wide_w_ready   (dwc_ni_rsp.w_ready),
      .wide_b_valid   (dwc_ni_rsp.b_valid),
      .wide_b         (dwc_ni_rsp.b),
      .wide_b_ready   (ni_dwc_req.b_ready),
      .narrow_aw_valid(dwc_tile_req.aw_valid),
      .narrow_aw      (dwc_tile_req.aw),
      .narrow_aw_ready(tile_dwc_rsp.aw_ready),
      .narrow_w_valid (dwc_tile_req.w_valid),
      .narrow_w       (dwc_tile_req.w),
      .narrow_w_ready (tile_dwc_rsp.w_ready),
      .narrow_b_valid (tile_dwc_rsp.b_valid),
      .narrow_b       (tile_dwc_rsp.b),
      .narrow_b_ready (dwc_tile_req.b_ready)
  );

  wp_axi_dwc_down_rd #(
      .TRACK_DEPTH(TRACK_DEPTH)
  ) u_read (
      .clk_noc        (clk_noc),
      .rst_noc_n      (rst_noc_n),
      .wide_ar_valid  (ni_dwc_req.ar_valid),
      .wide_ar        (ni_dwc_req.ar),
      .wide_ar_ready  (dwc_ni_rsp.ar_ready),
      .wide_r_valid   (dwc_ni_rsp.r_valid),
      .wide_r         (dwc_ni_rsp.r),
      .wide_r_ready   (ni_dwc_req.r_ready),
      .narrow_ar_valid(dwc_tile_req.ar_valid),
      .narrow_ar      (dwc_tile_req.ar),
      .narrow_ar_ready(tile_dwc_rsp.ar_ready),
      .narrow_r_valid (tile_dwc_rsp.r_valid),
      .narrow_r       (tile_dwc_rsp.r),
      .narrow_r_ready (dwc_tile_req.r_ready)
  );

endmodule
