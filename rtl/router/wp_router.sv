// Five-port mesh router

module wp_router
  import wp_pkg::*;
#(
    parameter int unsigned MESH_X    = 6,
    parameter int unsigned MESH_Y    = 6,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                    clk_noc,
    input  logic                                    rst_noc_n,
    input  coord_t                                  router_x,
    input  coord_t                                  router_y,
    input  rtr_cfg_t                                regs_rtr_cfg,
    input  link_t    [NUM_PORTS-1:0]                link_rtr_flit,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0] rtr_link_credit,
    output link_t    [NUM_PORTS-1:0]                rtr_link_flit,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0] link_rtr_credit,
    output ssr_t     [ NUM_DIRS-1:0]                rtr_link_ssr,
    input  ssr_t     [ NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_ssr,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] rtr_link_token,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] link_rtr_token,
    output hint_t    [ NUM_DIRS-1:0]                rtr_link_hint,
    input  hint_t    [ NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_hint
);

  logic rst_router_n;

  // Release the router from a stage of its own
  wp_rst_stage u_rst_stage (
      .clk        (clk_noc),
      .rst_async_n(rst_noc_n),
      .rst_stage_n(rst_router_n)
  );

  // Allocation and setup stages
  rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_alloc_front_setup;
  rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_alloc_ahead;
  rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_setup_head_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_bypass_valid_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_input_own_setup;
  rtr_cand_t [NUM_PORTS-1:0] alloc_setup_cand;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] setup_qualified;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] setup_alloc_aged_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] setup_alloc_eligible_setup;
  logic [NUM_PORTS-1:0] setup_alloc_vc_ok;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_alloc_avail_setup;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] credit_alloc_token_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] credit_alloc_count_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] credit_alloc_token_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_alloc_due_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_credit_spend_setup;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] alloc_token_spend_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_credit_free_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_output_held_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] alloc_output_straight_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] setup_bypass_aged_wait_setup;
  ssr_t [NUM_DIRS-1:0] alloc_bypass_ssr_setup;
  hint_t [NUM_DIRS-1:0] alloc_bypass_hint_setup;

  // Bypass decisions, all zero with a hop limit of one. The registered
  // expectation is read only by the bound checker.
  logic [NUM_DIRS-1:0] bypass_alloc_local_win_setup;
  logic [NUM_DIRS-1:0] bypass_alloc_hint_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_alloc_claim_setup;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_alloc_release_trav;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_credit_spend_setup;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_token_spend_setup;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_credit_pass_setup;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_credit_restore_trav;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_token_restore_trav;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] bypass_credit_land_trav;
  logic [NUM_DIRS-1:0] bypass_input_pass_q;
  logic [NUM_DIRS-1:0] bypass_input_land_q;
  rtr_plan_t [NUM_DIRS-1:0] bypass_input_plan_q;
  logic [NUM_DIRS-1:0] bypass_xbar_select_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_DIRS-1:0] bypass_expect_valid_q;
  logic [NUM_DIRS-1:0] bypass_expect_cut_q;
  /* verilator lint_on UNUSEDSIGNAL */
  vc_t [NUM_DIRS-1:0] bypass_expect_vc_q;
  logic [NUM_DIRS-1:0] bypass_expect_head_q;
  logic [NUM_DIRS-1:0] bypass_expect_tail_q;

  // Traversal stage
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_input_grant_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] alloc_xbar_select_q;
  flit_t [NUM_PORTS-1:0] input_xbar_flit_trav;
  link_t [NUM_PORTS-1:0] link_write_flit;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input
    logic input_pass_q;
    logic input_land_q;
    vc_t input_vc_q;
    logic input_head_q;
    logic input_tail_q;
    rtr_plan_t input_plan_q;

    if (port < NUM_DIRS) begin : gen_mesh
      assign input_pass_q = bypass_input_pass_q[port];
      assign input_land_q = bypass_input_land_q[port];
      assign input_vc_q   = bypass_expect_vc_q[port];
      assign input_head_q = bypass_expect_head_q[port];
      assign input_tail_q = bypass_expect_tail_q[port];
      assign input_plan_q = bypass_input_plan_q[port];
    end else begin : gen_local
      assign input_pass_q = 1'b0;
      assign input_land_q = 1'b0;
      assign input_vc_q   = '0;
      assign input_head_q = 1'b0;
      assign input_tail_q = 1'b0;
      assign input_plan_q = '0;
    end

    // Buffer the write fan-out of a mesh link, so the link wire sees only this buffer and the
    // bypass multiplexer of the opposite output
    if (HOP_LIMIT > 1 && port < NUM_DIRS) begin : gen_write_buf
      wp_link_buf #(
          .WIDTH($bits(link_t))
      ) u_write_buf (
          .data         (link_rtr_flit[port]),
          .data_buffered(link_write_flit[port])
      );
    end else begin : gen_write_direct
      assign link_write_flit[port] = link_rtr_flit[port];
    end

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_vc
      assign input_bypass_valid_setup[port][vc] = input_alloc_front_setup[port][vc].valid;
    end

    wp_router_input #(
        .MESH_X    (MESH_X),
        .MESH_Y    (MESH_Y),
        .HOP_LIMIT (HOP_LIMIT),
        .PLAN_AHEAD(HOP_LIMIT > 1 && port < NUM_DIRS)
    ) u_input (
        .clk_noc                (clk_noc),
        .rst_noc_n              (rst_router_n),
        .router_x               (router_x),
        .router_y               (router_y),
        .link_input_flit        (link_write_flit[port]),
        .bypass_input_pass_q    (input_pass_q),
        .bypass_input_land_q    (input_land_q),
        .bypass_input_vc_q      (input_vc_q),
        .bypass_input_head_q    (input_head_q),
        .bypass_input_tail_q    (input_tail_q),
        .bypass_input_plan_q    (input_plan_q),
        .alloc_input_grant_q    (alloc_input_grant_q[port]),
        .alloc_input_own_setup  (alloc_input_own_setup[port]),
        .input_alloc_front_setup(input_alloc_front_setup[port]),
        .input_alloc_ahead      (input_alloc_ahead[port]),
        .input_setup_head_q     (input_setup_head_q[port]),
        .input_xbar_flit_trav   (input_xbar_flit_trav[port])
    );
  end

  wp_router_alloc #(
      .HOP_LIMIT(HOP_LIMIT)
  ) u_alloc (
      .clk_noc                   (clk_noc),
      .rst_noc_n                 (rst_router_n),
      .input_alloc_front_setup   (input_alloc_front_setup),
      .input_alloc_ahead         (input_alloc_ahead),
      .credit_alloc_avail_setup  (credit_alloc_avail_setup),
      .credit_alloc_token_setup  (credit_alloc_token_setup),
      .credit_alloc_count_q      (credit_alloc_count_q),
      .credit_alloc_token_q      (credit_alloc_token_q),
      .credit_alloc_due_q        (credit_alloc_due_q),
      .setup_alloc_held_q        (alloc_output_held_q),
      .setup_alloc_aged_q        (setup_alloc_aged_q),
      .setup_alloc_eligible_setup(setup_alloc_eligible_setup),
      .setup_alloc_vc_ok         (setup_alloc_vc_ok),
      .bypass_alloc_hint_q       (bypass_alloc_hint_q),
      .link_alloc_flit           (link_write_flit),
      .bypass_alloc_pass_q       (bypass_input_pass_q),
      .setup_alloc_grant_q       (alloc_input_grant_q),
      .alloc_input_own_setup     (alloc_input_own_setup),
      .alloc_setup_cand          (alloc_setup_cand)
  );

  wp_router_setup #(
      .HOP_LIMIT(HOP_LIMIT)
  ) u_setup (
      .clk_noc                     (clk_noc),
      .rst_noc_n                   (rst_router_n),
      .regs_rtr_cfg                (regs_rtr_cfg),
      .input_alloc_front_setup     (input_alloc_front_setup),
      .input_setup_head_q          (input_setup_head_q),
      .alloc_setup_cand            (alloc_setup_cand),
      .credit_alloc_avail_setup    (credit_alloc_avail_setup),
      .credit_alloc_token_setup    (credit_alloc_token_setup),
      .bypass_alloc_local_win_setup(bypass_alloc_local_win_setup),
      .bypass_alloc_claim_setup    (bypass_alloc_claim_setup),
      .bypass_alloc_release_trav   (bypass_alloc_release_trav),
      .setup_qualified             (setup_qualified),
      .setup_alloc_vc_ok           (setup_alloc_vc_ok),
      .setup_alloc_aged_q          (setup_alloc_aged_q),
      .setup_alloc_eligible_setup  (setup_alloc_eligible_setup),
      .setup_bypass_aged_wait_setup(setup_bypass_aged_wait_setup),
      .alloc_credit_spend_setup    (alloc_credit_spend_setup),
      .alloc_token_spend_setup     (alloc_token_spend_setup),
      .alloc_credit_free_setup     (alloc_credit_free_setup),
      .alloc_bypass_ssr_setup      (alloc_bypass_ssr_setup),
      .alloc_bypass_hint_setup     (alloc_bypass_hint_setup),
      .alloc_output_held_q         (alloc_output_held_q),
      .alloc_output_straight_q     (alloc_output_straight_q),
      .alloc_input_grant_q         (alloc_input_grant_q),
      .alloc_xbar_select_q         (alloc_xbar_select_q)
  );

  if (HOP_LIMIT > 1) begin : gen_bypass
    logic local_valid_unused;

    wp_router_bypass #(
        .HOP_LIMIT(HOP_LIMIT)
    ) u_bypass (
        .clk_noc                     (clk_noc),
        .rst_noc_n                   (rst_router_n),
        .router_x                    (router_x),
        .router_y                    (router_y),
        .link_rtr_ssr                (link_rtr_ssr),
        .link_rtr_hint               (link_rtr_hint),
        .link_bypass_flit            (link_write_flit[NUM_DIRS-1:0]),
        .alloc_bypass_ssr_setup      (alloc_bypass_ssr_setup),
        .input_bypass_valid_setup    (input_bypass_valid_setup[NUM_DIRS-1:0]),
        .credit_bypass_avail_setup   (credit_alloc_avail_setup[NUM_DIRS-1:0]),
        .credit_bypass_token_setup   (credit_alloc_token_setup),
        .alloc_bypass_held_q         (alloc_output_held_q[NUM_DIRS-1:0]),
        .alloc_bypass_straight_q     (alloc_output_straight_q),
        .setup_bypass_aged_wait_setup(setup_bypass_aged_wait_setup),
        .bypass_alloc_local_win_setup(bypass_alloc_local_win_setup),
        .bypass_alloc_hint_q         (bypass_alloc_hint_q),
        .bypass_alloc_claim_setup    (bypass_alloc_claim_setup),
        .bypass_alloc_release_trav   (bypass_alloc_release_trav),
        .bypass_credit_spend_setup   (bypass_credit_spend_setup),
        .bypass_token_spend_setup    (bypass_token_spend_setup),
        .bypass_credit_pass_setup    (bypass_credit_pass_setup),
        .bypass_credit_restore_trav  (bypass_credit_restore_trav),
        .bypass_token_restore_trav   (bypass_token_restore_trav),
        .bypass_credit_land_trav     (bypass_credit_land_trav),
        .bypass_input_pass_q         (bypass_input_pass_q),
        .bypass_input_land_q         (bypass_input_land_q),
        .bypass_input_plan_q         (bypass_input_plan_q),
        .bypass_xbar_select_q        (bypass_xbar_select_q),
        .bypass_expect_valid_q       (bypass_expect_valid_q),
        .bypass_expect_cut_q         (bypass_expect_cut_q),
        .bypass_expect_vc_q          (bypass_expect_vc_q),
        .bypass_expect_head_q        (bypass_expect_head_q),
        .bypass_expect_tail_q        (bypass_expect_tail_q)
    );

    assign rtr_link_ssr  = alloc_bypass_ssr_setup;
    assign rtr_link_hint = alloc_bypass_hint_setup;
    assign local_valid_unused = ^input_bypass_valid_setup[PORT_LOCAL];
  end else begin : gen_no_bypass
    logic bypass_inputs_unused;

    // Every local winner wins its output, and nothing passes
    assign bypass_alloc_local_win_setup = '1;
    assign bypass_alloc_hint_q = '0;
    assign bypass_alloc_claim_setup = '0;
    assign bypass_alloc_release_trav = '0;
    assign bypass_credit_spend_setup = '0;
    assign bypass_token_spend_setup = '0;
    assign bypass_credit_pass_setup = '0;
    assign bypass_credit_restore_trav = '0;
    assign bypass_token_restore_trav = '0;
    assign bypass_credit_land_trav = '0;
    assign bypass_input_pass_q = '0;
    assign bypass_input_land_q = '0;
    assign bypass_input_plan_q = '0;
    assign bypass_xbar_select_q = '0;
    assign bypass_expect_valid_q = '0;
    assign bypass_expect_cut_q = '0;
    assign bypass_expect_vc_q = '0;
    assign bypass_expect_head_q = '0;
    assign bypass_expect_tail_q = '0;

    assign rtr_link_ssr = '0;
    assign rtr_link_hint = '0;
    assign bypass_inputs_unused = ^{
        link_rtr_ssr,
        link_rtr_hint,
        alloc_bypass_ssr_setup,
        alloc_bypass_hint_setup,
        alloc_output_straight_q,
        setup_bypass_aged_wait_setup,
        input_bypass_valid_setup
    };
  end

  wp_router_credit #(
      .HOP_LIMIT(HOP_LIMIT)
  ) u_credit (
      .clk_noc                   (clk_noc),
      .rst_noc_n                 (rst_router_n),
      .link_rtr_credit           (link_rtr_credit),
      .link_rtr_token            (link_rtr_token),
      .alloc_credit_spend_setup  (alloc_credit_spend_setup),
      .alloc_token_spend_setup   (alloc_token_spend_setup),
      .alloc_credit_free_setup   (alloc_credit_free_setup),
      .alloc_input_grant_q       (alloc_input_grant_q),
      .bypass_credit_spend_setup (bypass_credit_spend_setup),
      .bypass_token_spend_setup  (bypass_token_spend_setup),
      .bypass_credit_pass_setup  (bypass_credit_pass_setup),
      .bypass_credit_restore_trav(bypass_credit_restore_trav),
      .bypass_token_restore_trav (bypass_token_restore_trav),
      .bypass_credit_land_trav   (bypass_credit_land_trav),
      .credit_alloc_avail_setup  (credit_alloc_avail_setup),
      .credit_alloc_token_setup  (credit_alloc_token_setup),
      .credit_alloc_count_q      (credit_alloc_count_q),
      .credit_alloc_token_q      (credit_alloc_token_q),
      .credit_alloc_due_q        (credit_alloc_due_q),
      .rtr_link_credit           (rtr_link_credit),
      .rtr_link_token            (rtr_link_token)
  );

  wp_router_xbar #(
      .HOP_LIMIT(HOP_LIMIT)
  ) u_xbar (
      .input_xbar_flit_trav(input_xbar_flit_trav),
      .alloc_xbar_select_q (alloc_xbar_select_q),
      .link_rtr_flit       (link_rtr_flit[NUM_DIRS-1:0]),
      .bypass_xbar_select_q(bypass_xbar_select_q),
      .rtr_link_flit       (rtr_link_flit)
  );

endmodule
