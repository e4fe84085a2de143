// Register block checker binding

bind wp_regs wp_regs_checker #(
    .NUM_NODES(NUM_NODES)
) u_checker (
    .clk_noc(clk_noc),
    .rst_noc_n(rst_regs_n),
    .apb_regs_req(apb_regs_req),
    .regs_apb_rsp(regs_apb_rsp),
    .regs_fw_written(regs_fw_written),
    .regs_tgt_fence_clear(regs_tgt_fence_clear)
);
