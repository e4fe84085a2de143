// Target network interface checker binding

bind wp_ni_targ wp_ni_targ_checker #(
    .RD_ENTRIES (RD_ENTRIES),
    .WR_ENTRIES (WR_ENTRIES),
    .BUFFERS    (BUFFERS),
    .RD_RESERVE (RD_RESERVE),
    .WR_RESERVE (WR_RESERVE),
    .BUF_RESERVE(BUF_RESERVE)
) u_checker (
    .clk_noc          (clk_noc),
    .rst_noc_n        (rst_noc_n),
    .tile_rst_sync_n  (tile_rst_sync_n),
    .ni_tile_axi_req  (ni_tile_axi_req),
    .tile_ni_axi_rsp  (tile_ni_axi_rsp),
    .node_ni_req_valid(node_ni_req_valid),
    .node_ni_req_flit (node_ni_req_flit),
    .ni_node_req_ready(ni_node_req_ready),
    .ni_node_rsp_valid(ni_node_rsp_valid),
    .ni_node_rsp_flit (ni_node_rsp_flit),
    .node_ni_rsp_ready(node_ni_rsp_ready),
    .job_push         (job_push),
    .job_len          (job.len),
    .rd_busy_count    (rd_busy_count),
    .rd_bulk_count    (rd_bulk_count),
    .wr_busy_count    (wr_busy_count),
    .wr_bulk_count    (wr_bulk_count),
    .buf_busy_count   (buf_busy_count)
);
