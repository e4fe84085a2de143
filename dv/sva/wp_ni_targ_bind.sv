// Target network interface checker binding

// Take the build from WP_HAS_CDC, which the harness defines from its top parameters. A unit
// testbench moves the tile valids and the tile reset together as the crossing does, so it
// checks as the default build.
`ifndef WP_HAS_CDC
`define WP_HAS_CDC 1
`endif

bind wp_ni_targ wp_ni_targ_checker #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES),
    .BUFFERS    (BUFFERS),
    .RD_RESERVE (RD_RESERVE),
    .WR_RESERVE (WR_RESERVE),
    .BUF_RESERVE(BUF_RESERVE),
    .HAS_CDC    (`WP_HAS_CDC)
) u_checker (
    .clk_noc            (clk_noc),
    .rst_noc_n          (rst_noc_n),
    .tile_rst_sync_n    (tile_rst_sync_n),
    .ni_tile_axi_req    (ni_tile_axi_req),
    .tile_ni_axi_rsp    (tile_ni_axi_rsp),
    .node_ni_count_port (node_ni_count_port),
    .node_ni_req_valid  (node_ni_req_valid),
    .node_ni_req_flit   (node_ni_req_flit),
    .ni_node_req_ready  (ni_node_req_ready),
    .ni_node_rsp_valid  (ni_node_rsp_valid),
    .ni_node_rsp_flit   (ni_node_rsp_flit),
    .node_ni_rsp_ready  (node_ni_rsp_ready),
    .job_push           (job_push),
    .job_len            (job.len),
    .rd_busy_count      (rd_busy_count),
    .rd_bulk_count      (rd_bulk_count),
    .wr_busy_count      (wr_busy_count),
    .wr_bulk_count      (wr_bulk_count),
    .buf_busy_count     (buf_busy_count),
    .regs_ni_cfg        (regs_ni_cfg),
    .regs_ni_fence_clear(regs_ni_fence_clear),
    .ni_regs_fenced     (ni_regs_fenced),
    .rd_alloc_valid     (rd_alloc_valid),
    .rd_alloc_bulk      (rd_alloc_bulk),
    .rd_alloc_info      (rd_alloc_info),
    .wr_alloc_valid     (wr_alloc_valid),
    .wr_alloc_bulk      (wr_alloc_bulk),
    .wr_alloc_info      (wr_alloc_info),
    .ans_push           (ans_push),
    .ans_info           (ans_info),
    .slot_release_now   (slot_release_now),
    .buf_read_request         (buf_read_request),
    .buf_read_grant           (buf_read_grant),
    .rsp_fetch_valid    ({g_inject[1].u_inject.fetch_valid_q, g_inject[0].u_inject.fetch_valid_q}),
    .rsp_queue_ready    ({g_inject[1].u_inject.unused_out_ready,
                          g_inject[0].u_inject.unused_out_ready})
);
