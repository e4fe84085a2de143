// Router bypass control

module wp_router_bypass
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                    clk_noc,
    input  logic                                    rst_noc_n,
    input  coord_t                                  router_x,
    input  coord_t                                  router_y,
    input  ssr_t     [ NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_ssr,
    input  hint_t    [ NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_hint,
    input  link_t    [ NUM_DIRS-1:0]                link_bypass_flit,
    input  ssr_t     [ NUM_DIRS-1:0]                alloc_bypass_ssr_setup,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] input_bypass_valid_setup,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] credit_bypass_avail_setup,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] credit_bypass_token_setup,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] alloc_bypass_held_q,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] alloc_bypass_straight_q,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] setup_bypass_aged_wait_setup,
    output logic     [ NUM_DIRS-1:0]                bypass_alloc_local_win_setup,
    output logic     [ NUM_DIRS-1:0]                bypass_alloc_hint_q,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_alloc_claim_setup,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_alloc_release_trav,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_credit_spend_setup,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_token_spend_setup,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_credit_pass_setup,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_credit_restore_trav,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_token_restore_trav,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] bypass_credit_land_trav,
    output logic     [ NUM_DIRS-1:0]                bypass_input_pass_q,
    output logic     [ NUM_DIRS-1:0]                bypass_input_land_q,
    output rtr_plan_t [NUM_DIRS-1:0]                bypass_input_plan_q,
    output logic     [ NUM_DIRS-1:0]                bypass_xbar_select_q,
    output logic     [ NUM_DIRS-1:0]                bypass_expect_valid_q,
    output logic     [ NUM_DIRS-1:0]                bypass_expect_cut_q,
    output vc_t      [ NUM_DIRS-1:0]                bypass_expect_vc_q,
    output logic     [ NUM_DIRS-1:0]                bypass_expect_head_q,
    output logic     [ NUM_DIRS-1:0]                bypass_expect_tail_q
);

  // Registered decision per input link
  logic [NUM_DIRS-1:0] expect_valid_q;
  logic [NUM_DIRS-1:0] expect_pass_q;
  logic [NUM_DIRS-1:0] expect_cut_q;
  logic [NUM_DIRS-1:0] expect_head_q;
  logic [NUM_DIRS-1:0] expect_tail_q;
  vc_t [NUM_DIRS-1:0] expect_vc_q;
  logic [NUM_DIRS-1:0] pass_token_q;
  logic [NUM_DIRS-1:0] pass_claim_q;
  logic [NUM_DIRS-1:0] hint_q;
  rtr_plan_t [NUM_DIRS-1:0] expect_plan_q;

  // Setup decision per input link, indexed by the input direction
  logic [NUM_DIRS-1:0] expect_valid;
  logic [NUM_DIRS-1:0] expect_pass;
  logic [NUM_DIRS-1:0] expect_cut;
  ssr_t [NUM_DIRS-1:0] expect_request;
  logic [NUM_DIRS-1:0] pass_token;
  logic [NUM_DIRS-1:0] pass_claim;
  logic [NUM_DIRS-1:0] hint_next;
  rtr_plan_t [NUM_DIRS-1:0] expect_plan;

  for (genvar in_dir = 0; in_dir < NUM_DIRS; in_dir++) begin : gen_link
    localparam int unsigned OUT_DIR = (in_dir + 2) % NUM_DIRS;

    // Candidates for the outgoing link (local winner at distance 0) and for the incoming link
    logic [HOP_LIMIT-1:0] out_valid;
    logic [HOP_LIMIT-1:0] out_aged;
    logic [HOP_LIMIT-1:0] out_pool;
    logic [HOP_LIMIT-1:0] out_top;
    logic [HOP_LIMIT:1] in_valid;
    logic [HOP_LIMIT:1] in_aged;
    logic [HOP_LIMIT:1] in_pool;
    logic [HOP_LIMIT:1] in_top;
    logic [HOP_LIMIT-1:1] can_pass;
    logic [HOP_LIMIT-1:1] needs_token;
    logic write_pending;
    logic [NUM_VCS-1:0] head_stop;

    always_comb begin
      out_valid[0] = alloc_bypass_ssr_setup[OUT_DIR].valid;
      out_aged[0]  = alloc_bypass_ssr_setup[OUT_DIR].aged;
      for (int unsigned distance = 1; distance < HOP_LIMIT; distance++) begin
        out_valid[distance] = link_rtr_ssr[in_dir][distance-1].valid &&
            (link_rtr_ssr[in_dir][distance-1].hops > hops_t'(distance));
        out_aged[distance] = link_rtr_ssr[in_dir][distance-1].aged;
      end
      for (int unsigned distance = 1; distance <= HOP_LIMIT; distance++) begin
        in_valid[distance] = link_rtr_ssr[in_dir][distance-1].valid &&
            (link_rtr_ssr[in_dir][distance-1].hops >= hops_t'(distance));
        in_aged[distance] = link_rtr_ssr[in_dir][distance-1].aged;
      end
    end

    // Rank aged first, then nearest, by fixed priority
    assign out_pool = ((out_valid & out_aged) != '0) ? (out_valid & out_aged) : out_valid;
    assign in_pool  = ((in_valid & in_aged) != '0) ? (in_valid & in_aged) : in_valid;

    always_comb begin
      out_top = '0;
      for (int distance = HOP_LIMIT - 1; distance >= 0; distance--) begin
        if (out_pool[distance]) begin
          out_top = '0;
          out_top[distance] = 1'b1;
        end
      end
      in_top = '0;
      for (int distance = HOP_LIMIT; distance >= 1; distance--) begin
        if (in_pool[distance]) begin
          in_top = '0;
          in_top[distance] = 1'b1;
        end
      end
    end

    // A flit of this VC is still buffered here, or one lands this cycle
    assign write_pending = expect_valid_q[in_dir] && !expect_pass_q[in_dir];

    // Stop a passing head where its output VC is held or an aged head here waits for it
    assign head_stop = alloc_bypass_held_q[OUT_DIR] | setup_bypass_aged_wait_setup[OUT_DIR];

    // Check the local reasons to stop each passing request
    always_comb begin
      for (int unsigned distance = 1; distance < HOP_LIMIT; distance++) begin
        vc_t vc;
        logic resource_ok;
        logic vc_ok;
        vc = link_rtr_ssr[in_dir][distance-1].vc;
        needs_token[distance] = (link_rtr_ssr[in_dir][distance-1].hops != hops_t'(distance + 1));
        resource_ok = needs_token[distance] ? credit_bypass_token_setup[OUT_DIR][vc] :
            credit_bypass_avail_setup[OUT_DIR][vc];
        if (link_rtr_ssr[in_dir][distance-1].head) begin
          vc_ok = !head_stop[vc];
        end else begin
          vc_ok = alloc_bypass_held_q[OUT_DIR][vc] && alloc_bypass_straight_q[OUT_DIR][vc];
        end
        can_pass[distance] = in_top[distance] && resource_ok && vc_ok &&
            !input_bypass_valid_setup[in_dir][vc] &&
            !(write_pending && (expect_vc_q[in_dir] == vc));
      end
    end

    // Grant the outgoing link to its top request only, else leave it idle
    always_comb begin
      expect_pass[in_dir] = 1'b0;
      pass_token[in_dir]  = 1'b0;
      for (int unsigned distance = 1; distance < HOP_LIMIT; distance++) begin
        if (out_top[distance] && can_pass[distance]) begin
          expect_pass[in_dir] = 1'b1;
          pass_token[in_dir]  = needs_token[distance];
        end
      end
    end

    assign bypass_alloc_local_win_setup[OUT_DIR] = out_top[0];

    // Plan the route here of every request's packet in parallel with the ranking
    rtr_plan_t [HOP_LIMIT:1] plan;

    always_comb begin
      for (int unsigned distance = 1; distance <= HOP_LIMIT; distance++) begin
        plan[distance] = xy_plan(router_x, router_y, link_rtr_ssr[in_dir][distance-1].dst_x,
                                 link_rtr_ssr[in_dir][distance-1].dst_y,
                                 link_rtr_ssr[in_dir][distance-1].urgency, HOP_LIMIT);
      end
    end

    // Take the top request of the incoming link
    always_comb begin
      expect_request[in_dir] = '0;
      expect_plan[in_dir] = '0;
      expect_cut[in_dir] = 1'b0;
      for (int unsigned distance = 1; distance <= HOP_LIMIT; distance++) begin
        if (in_top[distance]) begin
          expect_request[in_dir] = link_rtr_ssr[in_dir][distance-1];
          expect_plan[in_dir] = plan[distance];
          expect_cut[in_dir] = (link_rtr_ssr[in_dir][distance-1].hops != hops_t'(distance)) &&
              !expect_pass[in_dir];
        end
      end
    end

    assign expect_valid[in_dir] = (in_valid != '0);
    assign pass_claim[in_dir] = expect_pass[in_dir] && expect_request[in_dir].head &&
        !expect_request[in_dir].tail;

    // Register a hint from upstream that reaches beyond this router
    always_comb begin
      hint_next[in_dir] = 1'b0;
      for (int unsigned distance = 1; distance < HOP_LIMIT; distance++) begin
        if (link_rtr_hint[in_dir][distance-1].valid &&
            (link_rtr_hint[in_dir][distance-1].hops > hops_t'(distance))) begin
          hint_next[in_dir] = 1'b1;
        end
      end
    end

    // Reserve for the passing request and return the token it came with
    always_comb begin
      bypass_credit_spend_setup[OUT_DIR] = '0;
      bypass_token_spend_setup[OUT_DIR] = '0;
      bypass_alloc_claim_setup[OUT_DIR] = '0;
      bypass_credit_pass_setup[in_dir] = '0;
      if (expect_pass[in_dir]) begin
        bypass_credit_spend_setup[OUT_DIR][expect_request[in_dir].vc] = !pass_token[in_dir];
        bypass_token_spend_setup[OUT_DIR][expect_request[in_dir].vc] = pass_token[in_dir];
        bypass_alloc_claim_setup[OUT_DIR][expect_request[in_dir].vc] = pass_claim[in_dir];
        bypass_credit_pass_setup[in_dir][expect_request[in_dir].vc] = 1'b1;
      end
    end

    // Hand back an unused grant, free the VC at a passing tail, and take the
    // landing slot for a flit cut short here
    always_comb begin
      logic unused;
      logic tail_passes;
      unused = expect_pass_q[in_dir] && !link_bypass_flit[in_dir].valid;
      tail_passes = expect_pass_q[in_dir] && link_bypass_flit[in_dir].valid &&
          expect_tail_q[in_dir] && !expect_head_q[in_dir];
      bypass_credit_restore_trav[OUT_DIR] = '0;
      bypass_token_restore_trav[OUT_DIR] = '0;
      bypass_alloc_release_trav[OUT_DIR] = '0;
      bypass_credit_land_trav[in_dir] = '0;
      bypass_credit_restore_trav[OUT_DIR][expect_vc_q[in_dir]] = unused && !pass_token_q[in_dir];
      bypass_token_restore_trav[OUT_DIR][expect_vc_q[in_dir]] = unused && pass_token_q[in_dir];
      bypass_alloc_release_trav[OUT_DIR][expect_vc_q[in_dir]] = (unused && pass_claim_q[in_dir]) ||
          tail_passes;
      bypass_credit_land_trav[in_dir][expect_vc_q[in_dir]] = expect_cut_q[in_dir] &&
          link_bypass_flit[in_dir].valid;
    end

    assign bypass_xbar_select_q[OUT_DIR] = expect_pass_q[in_dir];
  end

  // Register the decisions for the traversal cycle
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      expect_valid_q <= '0;
      expect_pass_q <= '0;
      expect_cut_q <= '0;
      expect_head_q <= '0;
      expect_tail_q <= '0;
      expect_vc_q <= '0;
      pass_token_q <= '0;
      pass_claim_q <= '0;
      hint_q <= '0;
      expect_plan_q <= '0;
    end else begin
      expect_valid_q <= expect_valid;
      expect_pass_q <= expect_pass;
      expect_cut_q <= expect_cut;
      pass_token_q <= pass_token;
      pass_claim_q <= pass_claim;
      hint_q <= hint_next;
      expect_plan_q <= expect_plan;
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        expect_head_q[dir] <= expect_request[dir].head;
        expect_tail_q[dir] <= expect_request[dir].tail;
        expect_vc_q[dir] <= expect_request[dir].vc;
      end
    end
  end

  // Apply a hint to the output in the direction it travels
  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      bypass_alloc_hint_q[(dir+2)%NUM_DIRS] = hint_q[dir];
    end
  end

  assign bypass_input_pass_q = expect_pass_q;
  assign bypass_input_land_q = expect_valid_q & ~expect_pass_q;
  assign bypass_input_plan_q = expect_plan_q;
  assign bypass_expect_valid_q = expect_valid_q;
  assign bypass_expect_cut_q = expect_cut_q;
  assign bypass_expect_vc_q = expect_vc_q;
  assign bypass_expect_head_q = expect_head_q;
  assign bypass_expect_tail_q = expect_tail_q;

endmodule
