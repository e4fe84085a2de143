// Regulator checker binding

bind wp_qos_reg wp_qos_reg_checker #(
    .BALANCE_W(BALANCE_W)
) qos_reg_checker_i (
    .clk_noc       (clk_noc),
    .rst_noc_n     (rst_noc_n),
    .regs_reg_cfg  (regs_reg_cfg),
    .ni_reg_spend  (ni_reg_spend),
    .reg_ni_pass   (reg_ni_pass),
    .reg_ni_urgency(reg_ni_urgency),
    .fill          ({g_bucket[1].fill_q, g_bucket[0].fill_q}),
    .balance       ({g_bucket[1].balance, g_bucket[0].balance})
);
