// Router VC and switch allocator

module wp_router_alloc
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                                   clk_noc,
    input  logic                                                   rst_noc_n,
    input  rtr_cfg_t                                               regs_rtr_cfg,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_valid_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_head_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_tail_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] input_alloc_route_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][URGENCY_W-1:0] input_alloc_urgency_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][   HOPS_W-1:0] input_alloc_hops_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                credit_alloc_avail_setup,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                credit_alloc_token_setup,
    input  logic     [ NUM_DIRS-1:0]                               bypass_alloc_local_win_setup,
    input  logic     [ NUM_DIRS-1:0]                               bypass_alloc_hint_q,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_alloc_claim_setup,
    input  logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_alloc_release_trav,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_credit_spend_setup,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                alloc_token_spend_setup,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_credit_free_setup,
    output ssr_t     [ NUM_DIRS-1:0]                               alloc_bypass_ssr_setup,
    output hint_t    [ NUM_DIRS-1:0]                               alloc_bypass_hint_setup,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_output_held_q,
    output logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                alloc_output_straight_q,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_input_grant_q,
    output logic     [NUM_PORTS-1:0][NUM_PORTS-1:0]                alloc_xbar_select_q
);

  localparam int unsigned NUM_REQ = NUM_PORTS * NUM_VCS;
  localparam logic [NUM_VCS-1:0] LATENCY_VCS = 4'b0011;

  typedef logic [HOPS_W-1:0] hops_t;

  // Output VC ownership and aging state
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_held_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] output_straight_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][AGING_W-1:0] wait_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] aged_q;

  // Setup-cycle decisions
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] eligible;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] hint_held;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] request;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] use_token;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][HOPS_W-1:0] plan_hops;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_pick_next;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_pick_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_pick;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_pick;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] grant;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] input_route;
  logic [NUM_PORTS-1:0] input_rotation;
  logic [NUM_PORTS-1:0] input_aged;
  logic [NUM_PORTS-1:0] input_latency;
  logic [NUM_PORTS-1:0][URGENCY_W-1:0] input_urgency;
  logic [NUM_PORTS-1:0] input_use_token;
  logic [NUM_PORTS-1:0][HOPS_W-1:0] input_hops;
  logic [NUM_PORTS-1:0][VC_W-1:0] input_vc;
  logic [NUM_PORTS-1:0] input_head;
  logic [NUM_PORTS-1:0] input_tail;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_pick;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_grant;
  logic [NUM_PORTS-1:0] output_local_valid;
  logic [NUM_PORTS-1:0] output_local_win;
  logic [NUM_PORTS-1:0] input_granted;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted_spend;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted_tail;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted_straight;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_req;

  // Find the resource of each flit's first hop: a credit to stop at the next
  // router, or the landing token to go on past it
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic credit_ok;
        logic token_ok;
        logic vc_free;
        logic hinted;
        credit_ok = 1'b0;
        token_ok  = 1'b0;
        vc_free   = 1'b0;
        hinted    = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (input_alloc_route_setup[port][vc][out]) begin
            credit_ok = credit_ok | credit_alloc_avail_setup[out][vc];
            vc_free   = vc_free | !output_held_q[out][vc];
          end
        end
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (input_alloc_route_setup[port][vc][dir]) begin
            token_ok = token_ok | credit_alloc_token_setup[dir][vc];
            hinted   = hinted | bypass_alloc_hint_q[dir];
          end
        end
        use_token[port][vc] = token_ok && (input_alloc_hops_setup[port][vc] > hops_t'(1));
        plan_hops[port][vc] = use_token[port][vc] ? input_alloc_hops_setup[port][vc] : hops_t'(1);
        eligible[port][vc] = input_alloc_valid_setup[port][vc] &&
            (credit_ok || use_token[port][vc]) &&
            (!input_alloc_head_setup[port][vc] || vc_free);
        hint_held[port][vc] = hinted && !LATENCY_VCS[vc] && !aged_q[port][vc];
      end
    end
  end

  // Keep non-aged bulk flits out where a latency hint is in force
  assign request = eligible & ~hint_held;

  // Pick the next aged request of the whole router one cycle ahead
  assign rotation_req = request & aged_q;

  wp_rr_arbiter #(
      .NUM_REQ(NUM_REQ)
  ) u_rotation (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (rotation_req),
      .advance(1'b1),
      .grant  (rotation_pick_next)
  );

  // The pointer passes every pick, granted or not, so a pick that lost its
  // request cannot hold the rotation and the wait of an aged flit stays bounded.
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      rotation_pick_q <= '0;
    end else begin
      rotation_pick_q <= rotation_pick_next;
    end
  end

  assign rotation_pick = rotation_pick_q & rotation_req;

  // Pick one VC per input
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input_stage
    wp_router_prio_arb #(
        .NUM_REQ(NUM_VCS)
    ) u_input_arb (
        .clk_noc  (clk_noc),
        .rst_noc_n(rst_noc_n),
        .req      (request[port]),
        .rotation (rotation_pick[port]),
        .aged     (aged_q[port]),
        .latency  (LATENCY_VCS),
        .urgency  (input_alloc_urgency_setup[port]),
        .advance  (input_granted[port]),
        .grant    (input_pick[port])
    );
  end

  // Carry the picked VC's route and rank to the output stage
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      input_route[port] = '0;
      input_rotation[port] = 1'b0;
      input_aged[port] = 1'b0;
      input_latency[port] = 1'b0;
      input_urgency[port] = '0;
      input_use_token[port] = 1'b0;
      input_hops[port] = '0;
      input_vc[port] = '0;
      input_head[port] = 1'b0;
      input_tail[port] = 1'b0;
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (input_pick[port][vc]) begin
          input_hops[port] = input_hops[port] | plan_hops[port][vc];
          input_vc[port] = input_vc[port] | vc_t'(vc);
          input_head[port] = input_head[port] | input_alloc_head_setup[port][vc];
          input_tail[port] = input_tail[port] | input_alloc_tail_setup[port][vc];
          input_route[port] = input_route[port] | input_alloc_route_setup[port][vc];
          input_rotation[port] = input_rotation[port] | rotation_pick[port][vc];
          input_aged[port] = input_aged[port] | aged_q[port][vc];
          input_latency[port] = input_latency[port] | LATENCY_VCS[vc];
          input_urgency[port] = input_urgency[port] | input_alloc_urgency_setup[port][vc];
          input_use_token[port] = input_use_token[port] | use_token[port][vc];
        end
      end
    end
  end

  // Pick one input per output
  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output_stage
    logic [NUM_PORTS-1:0] output_req;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_req
      if (xy_path(out, port)) begin : gen_path
        assign output_req[port] = input_route[port][out];
      end else begin : gen_no_path
        assign output_req[port] = 1'b0;
      end
    end

    wp_router_prio_arb #(
        .NUM_REQ(NUM_PORTS)
    ) u_output_arb (
        .clk_noc  (clk_noc),
        .rst_noc_n(rst_noc_n),
        .req      (output_req),
        .rotation (input_rotation),
        .aged     (input_aged),
        .latency  (input_latency),
        .urgency  (input_urgency),
        .advance  (output_local_win[out]),
        .grant    (output_pick[out])
    );

    assign output_local_valid[out] = (output_pick[out] != '0);
  end

  // Take the distance arbitration result on mesh outputs, the ejection port has no bypass
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      output_local_win[out] = output_local_valid[out];
      if (out < NUM_DIRS) begin
        output_local_win[out] = output_local_valid[out] && bypass_alloc_local_win_setup[out];
      end
    end
  end

  if (HOP_LIMIT > 1) begin : gen_requests
    // Drive the setup request of every mesh output's local winner with an AND-OR select
    always_comb begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        alloc_bypass_ssr_setup[dir] = '0;
        alloc_bypass_ssr_setup[dir].valid = output_local_valid[dir];
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (output_pick[dir][port]) begin
            alloc_bypass_ssr_setup[dir].hops = alloc_bypass_ssr_setup[dir].hops | input_hops[port];
            alloc_bypass_ssr_setup[dir].vc = alloc_bypass_ssr_setup[dir].vc | input_vc[port];
            alloc_bypass_ssr_setup[dir].head = alloc_bypass_ssr_setup[dir].head | input_head[port];
            alloc_bypass_ssr_setup[dir].tail = alloc_bypass_ssr_setup[dir].tail | input_tail[port];
            alloc_bypass_ssr_setup[dir].aged = alloc_bypass_ssr_setup[dir].aged | input_aged[port];
          end
        end
      end
    end

    // Hint the farthest planned stop of the eligible latency flits on each mesh output
    always_comb begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        logic [HOP_LIMIT:1] reach;
        reach = '0;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
            if (LATENCY_VCS[vc] && eligible[port][vc] && input_alloc_route_setup[port][vc][dir]) begin
              for (int unsigned distance = 1; distance <= HOP_LIMIT; distance++) begin
                if (plan_hops[port][vc] >= hops_t'(distance)) reach[distance] = 1'b1;
              end
            end
          end
        end
        alloc_bypass_hint_setup[dir] = '0;
        for (int unsigned distance = 1; distance <= HOP_LIMIT; distance++) begin
          if (reach[distance]) begin
            alloc_bypass_hint_setup[dir].valid = 1'b1;
            alloc_bypass_hint_setup[dir].hops  = hops_t'(distance);
          end
        end
      end
    end
  end else begin : gen_no_requests
    logic plan_unused;

    assign alloc_bypass_ssr_setup  = '0;
    assign alloc_bypass_hint_setup = '0;
    assign plan_unused = ^plan_hops;
  end

  // Combine the stage results into the grant
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      output_grant[out] = output_local_win[out] ? output_pick[out] : '0;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      input_granted[port] = 1'b0;
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        input_granted[port] = input_granted[port] | output_grant[out][port];
      end
      grant[port] = input_granted[port] ? input_pick[port] : '0;
    end
  end

  // Spend a credit or token and note tails per output VC
  always_comb begin
    alloc_credit_spend_setup = '0;
    alloc_token_spend_setup = '0;
    granted_spend = '0;
    granted_tail = '0;
    granted_straight = '0;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (output_grant[out][port]) begin
          granted_spend[out] = granted_spend[out] | input_pick[port];
          granted_tail[out] = granted_tail[out] | (input_pick[port] & input_alloc_tail_setup[port]);
          if (port == (out + 2) % NUM_DIRS && out < NUM_DIRS) begin
            granted_straight[out] = granted_straight[out] | input_pick[port];
          end
          if (out < NUM_DIRS && input_use_token[port]) begin
            alloc_token_spend_setup[out] = alloc_token_spend_setup[out] | input_pick[port];
          end else begin
            alloc_credit_spend_setup[out] = alloc_credit_spend_setup[out] | input_pick[port];
          end
        end
      end
    end
  end

  // Claim the output VC with a head and release it with the tail. Bypass
  // claims a head at its setup and releases at the passing tail or unused grant.
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      output_held_q <= '0;
      output_straight_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (out < NUM_DIRS && bypass_alloc_release_trav[out%NUM_DIRS][vc]) begin
            output_held_q[out][vc] <= 1'b0;
          end else if (out < NUM_DIRS && bypass_alloc_claim_setup[out%NUM_DIRS][vc]) begin
            output_held_q[out][vc] <= 1'b1;
            output_straight_q[out%NUM_DIRS][vc] <= 1'b1;
          end else if (granted_spend[out][vc]) begin
            output_held_q[out][vc] <= !granted_tail[out][vc];
            if (out < NUM_DIRS) begin
              output_straight_q[out%NUM_DIRS][vc] <= granted_straight[out][vc];
            end
          end
        end
      end
    end
  end

  assign alloc_output_held_q = output_held_q;
  assign alloc_output_straight_q = output_straight_q;

  // Age a head that was eligible and lost, for longer than its class threshold.
  // A cycle held back by a hint counts as lost, so the bulk flit still ages.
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
