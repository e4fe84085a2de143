// Router setup stage

module wp_router_setup
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                                  clk_noc,
    input  logic                                                  rst_noc_n,
    input  rtr_cfg_t                                              regs_rtr_cfg,
    input  rtr_front_t [NUM_PORTS-1:0][  NUM_VCS-1:0]              input_alloc_front_setup,
    input  rtr_front_t [NUM_PORTS-1:0][  NUM_VCS-1:0]              input_setup_head_q,
    input  rtr_cand_t  [NUM_PORTS-1:0]                             alloc_setup_cand,
    input  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              credit_alloc_avail_setup,
    input  logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]              credit_alloc_token_setup,
    input  logic       [ NUM_DIRS-1:0]                             bypass_alloc_local_win_setup,
    input  logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]              bypass_alloc_claim_setup,
    input  logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]              bypass_alloc_release_trav,
    output logic       [NUM_PORTS-1:0]                             setup_qualified,
    output logic       [NUM_PORTS-1:0]                             setup_alloc_vc_ok,
    output logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              setup_alloc_aged_q,
    output logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              setup_alloc_eligible_setup,
    output logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]              setup_bypass_aged_wait_setup,
    output logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              alloc_credit_spend_setup,
    output logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]              alloc_token_spend_setup,
    output logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              alloc_credit_free_setup,
    output ssr_t       [ NUM_DIRS-1:0]                             alloc_bypass_ssr_setup,
    output hint_t      [ NUM_DIRS-1:0]                             alloc_bypass_hint_setup,
    output logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              alloc_output_held_q,
    output logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]              alloc_output_straight_q,
    output logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]              alloc_input_grant_q,
    output logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]              alloc_xbar_select_q
);

  localparam logic [NUM_VCS-1:0] LATENCY_VCS = 4'b0011;

  function automatic int unsigned opposite(int unsigned dir);
    return (dir + 2) % NUM_DIRS;
  endfunction

  // Output VC ownership and aging state
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_held_q;
  port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0] output_owner_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][AGING_W-1:0] wait_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] aged_q;

  // Setup-cycle decisions. The route of a candidate is the output that holds
  // it, so its route bits are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  rtr_cand_t [NUM_PORTS-1:0] cand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] eligible;
  logic [NUM_PORTS-1:0] vc_ok;
  logic [NUM_PORTS-1:0] use_token;
  logic [NUM_PORTS-1:0] output_win;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_grant;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] grant;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted_spend;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted_tail;

  assign cand = alloc_setup_cand;

  // Find whether the front flit of every VC holds its resources and output VC
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic credit_ok;
        logic token_ok;
        logic vc_free;
        credit_ok = 1'b0;
        token_ok = 1'b0;
        vc_free = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (input_alloc_front_setup[port][vc].plan.route[out]) begin
            credit_ok = credit_ok | credit_alloc_avail_setup[out][vc];
            vc_free = vc_free | !output_held_q[out][vc];
          end
        end
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (input_alloc_front_setup[port][vc].plan.route[dir] &&
              (input_alloc_front_setup[port][vc].plan.hops > hops_t'(1))) begin
            token_ok = token_ok | credit_alloc_token_setup[dir][vc];
          end
        end
        eligible[port][vc] = input_alloc_front_setup[port][vc].valid && (credit_ok || token_ok) &&
            (!input_alloc_front_setup[port][vc].head || vc_free);
      end
    end
  end

  assign setup_alloc_eligible_setup = eligible;

  // Check every candidate's output VC on the registered owner: free for a
  // head, held by its own input for a body
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      if (cand[out].head) begin
        vc_ok[out] = !output_held_q[out][cand[out].vc];
      end else begin
        vc_ok[out] = output_held_q[out][cand[out].vc] &&
            (output_owner_q[out][cand[out].vc] == cand[out].port);
      end
    end
  end

  assign setup_alloc_vc_ok = vc_ok;

  if (HOP_LIMIT > 1) begin : gen_qualify
    // Qualify each registered candidate from flops and this cycle's returns
    always_comb begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        logic front_ok;
        logic credit_ok;
        front_ok = 1'b0;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (cand[out].port[port] && input_alloc_front_setup[port][cand[out].vc].valid &&
              (input_alloc_front_setup[port][cand[out].vc].pos == cand[out].pos)) begin
            front_ok = 1'b1;
          end
        end
        use_token[out] = 1'b0;
        if (out < NUM_DIRS) begin
          use_token[out] = (cand[out].plan.hops > hops_t'(1)) &&
              credit_alloc_token_setup[out%NUM_DIRS][cand[out].vc];
        end
        credit_ok = credit_alloc_avail_setup[out][cand[out].vc];
        setup_qualified[out] = cand[out].valid && front_ok && (use_token[out] || credit_ok) &&
            vc_ok[out];
      end
    end

    // Drive the setup request of every qualified mesh candidate, and hint a
    // registered latency candidate whether it qualifies or not
    always_comb begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        alloc_bypass_ssr_setup[dir] = '0;
        if (setup_qualified[dir]) begin
          alloc_bypass_ssr_setup[dir].valid = 1'b1;
          alloc_bypass_ssr_setup[dir].hops = use_token[dir] ? cand[dir].plan.hops : hops_t'(1);
          alloc_bypass_ssr_setup[dir].vc = cand[dir].vc;
          alloc_bypass_ssr_setup[dir].head = cand[dir].head;
          alloc_bypass_ssr_setup[dir].tail = cand[dir].tail;
          alloc_bypass_ssr_setup[dir].aged = cand[dir].aged;
          alloc_bypass_ssr_setup[dir].urgency = cand[dir].plan.urgency;
          alloc_bypass_ssr_setup[dir].dst_x = cand[dir].plan.dst_x;
          alloc_bypass_ssr_setup[dir].dst_y = cand[dir].plan.dst_y;
        end
        alloc_bypass_hint_setup[dir].valid = cand[dir].valid && LATENCY_VCS[cand[dir].vc];
        alloc_bypass_hint_setup[dir].hops = cand[dir].valid ? cand[dir].plan.hops : '0;
      end
    end

    // Mark the mesh output VCs that an aged head waits for. An aged VC was not granted in the
    // cycle before, so its front flit is in the head register, which is read here directly to
    // keep the mask off the grant multiplexer of the input unit.
    always_comb begin
      setup_bypass_aged_wait_setup = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
            if (aged_q[port][vc] && input_setup_head_q[port][vc].valid &&
                input_setup_head_q[port][vc].head &&
                input_setup_head_q[port][vc].plan.route[dir]) begin
              setup_bypass_aged_wait_setup[dir][vc] = 1'b1;
            end
          end
        end
      end
    end
  end else begin : gen_winners
    logic winners_unused;

    // Every winner of allocation already holds its credit and output VC
    always_comb begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        setup_qualified[out] = cand[out].valid;
      end
    end

    assign use_token = '0;
    assign alloc_bypass_ssr_setup = '0;
    assign alloc_bypass_hint_setup = '0;
    assign setup_bypass_aged_wait_setup = '0;
    assign winners_unused = ^{vc_ok, input_setup_head_q};
  end

  // Take the distance arbitration result on mesh outputs, the ejection port has no bypass
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      output_win[out] = setup_qualified[out];
      if (out < NUM_DIRS) begin
        output_win[out] = setup_qualified[out] && bypass_alloc_local_win_setup[out%NUM_DIRS];
      end
      output_grant[out] = output_win[out] ? cand[out].port : '0;
    end
  end

  // Grant the candidate VC of every winning output
  always_comb begin
    grant = '0;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (output_grant[out][port]) begin
          grant[port][cand[out].vc] = 1'b1;
        end
      end
    end
  end

  // Spend a credit or token and note tails per output VC
  always_comb begin
    alloc_credit_spend_setup = '0;
    alloc_token_spend_setup = '0;
    granted_spend = '0;
    granted_tail = '0;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      if (output_win[out]) begin
        granted_spend[out][cand[out].vc] = 1'b1;
        granted_tail[out][cand[out].vc] = cand[out].tail;
        if (out < NUM_DIRS && use_token[out]) begin
          alloc_token_spend_setup[out%NUM_DIRS][cand[out].vc] = 1'b1;
        end else begin
          alloc_credit_spend_setup[out][cand[out].vc] = 1'b1;
        end
      end
    end
  end

  // Claim the output VC with a head and release it with the tail. Bypass
  // claims a head at its setup and releases at the passing tail or unused grant.
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      output_held_q  <= '0;
      output_owner_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (out < NUM_DIRS && bypass_alloc_release_trav[out%NUM_DIRS][vc]) begin
            output_held_q[out][vc] <= 1'b0;
          end else if (out < NUM_DIRS && bypass_alloc_claim_setup[out%NUM_DIRS][vc]) begin
            output_held_q[out][vc] <= 1'b1;
            output_owner_q[out][vc] <= port_mask_t'(1) << opposite(out);
          end else if (granted_spend[out][vc]) begin
            output_held_q[out][vc]  <= !granted_tail[out][vc];
            output_owner_q[out][vc] <= cand[out].port;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        alloc_output_straight_q[dir][vc] = output_owner_q[dir][vc][opposite(dir)];
      end
    end
  end

  assign alloc_output_held_q = output_held_q;

  // Age a front flit that held its resources and output VC and was not
  // granted, for longer than its class threshold, whatever kept it back
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      wait_count_q <= '0;
      aged_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (grant[port][vc]) begin
            wait_count_q[port][vc] <= '0;
            aged_q[port][vc] <= 1'b0;
          end else if (eligible[port][vc]) begin
            if (wait_count_q[port][vc] != '1) begin
              wait_count_q[port][vc] <= wait_count_q[port][vc] + 1'b1;
            end
            if (wait_count_q[port][vc] >= regs_rtr_cfg.aging_threshold[vc[1]]) begin
              aged_q[port][vc] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign setup_alloc_aged_q = aged_q;
  assign alloc_credit_free_setup = grant;

  // Register the grant for the traversal cycle
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      alloc_input_grant_q <= '0;
      alloc_xbar_select_q <= '0;
    end else begin
      alloc_input_grant_q <= grant;
      alloc_xbar_select_q <= output_grant;
    end
  end

endmodule
