// Router checker binding

bind wp_router wp_router_checker #(
    .HOP_LIMIT(HOP_LIMIT)
) u_router_checker (
    .clk_noc                  (clk_noc),
    .rst_noc_n                (rst_router_n),
    .regs_rtr_cfg             (regs_rtr_cfg),
    .link_rtr_flit            (link_rtr_flit),
    .rtr_link_credit          (rtr_link_credit),
    .rtr_link_flit            (rtr_link_flit),
    .link_rtr_credit          (link_rtr_credit),
    .rtr_link_ssr             (rtr_link_ssr),
    .link_rtr_ssr             (link_rtr_ssr),
    .rtr_link_token           (rtr_link_token),
    .link_rtr_token           (link_rtr_token),
    .input_alloc_front_setup  (input_alloc_front_setup),
    .alloc_setup_cand         (alloc_setup_cand),
    .setup_qualified          (setup_qualified),
    .alloc_credit_spend_setup (alloc_credit_spend_setup),
    .alloc_token_spend_setup  (alloc_token_spend_setup),
    .bypass_credit_spend_setup(bypass_credit_spend_setup),
    .bypass_token_spend_setup (bypass_token_spend_setup),
    .alloc_input_own_setup    (alloc_input_own_setup),
    .alloc_input_grant_q      (alloc_input_grant_q),
    .setup_alloc_aged_q       (setup_alloc_aged_q),
    .alloc_xbar_select_q      (alloc_xbar_select_q),
    .bypass_input_pass_q      (bypass_input_pass_q),
    .bypass_expect_valid_q    (bypass_expect_valid_q),
    .bypass_expect_cut_q      (bypass_expect_cut_q),
    .bypass_expect_vc_q       (bypass_expect_vc_q),
    .bypass_expect_head_q     (bypass_expect_head_q),
    .bypass_expect_tail_q     (bypass_expect_tail_q),
    .credit_count_q           (u_credit.credit_count_q),
    .token_q                  (u_credit.token_q),
    .reserve_used_q           (u_credit.reserve_used_q)
);
