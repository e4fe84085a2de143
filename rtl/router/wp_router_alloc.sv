// Router VC and switch allocator

module wp_router_alloc
  import wp_pkg::*;
(
    input  logic                                                   clk_noc,
    input  logic                                                   rst_noc_n,
    input  rtr_cfg_t                                               regs_rtr_cfg,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_valid_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_head_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_tail_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] input_alloc_route_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][URGENCY_W-1:0] input_alloc_urgency_setup,
    input  logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                credit_alloc_avail_setup,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_credit_spend_setup,
    output logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_input_grant_q,
    output logic     [NUM_PORTS-1:0][NUM_PORTS-1:0]                alloc_xbar_select_q
);

  localparam int unsigned NUM_REQ = NUM_PORTS * NUM_VCS;
  localparam logic [NUM_VCS-1:0] LATENCY_VCS = 4'b0011;

  // Output VC ownership and aging state
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_held_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][AGING_W-1:0] wait_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] aged_q;

  // Setup-cycle decisions
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] request;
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
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_pick;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_grant;
  logic [NUM_PORTS-1:0] output_local_valid;
  logic [NUM_PORTS-1:0] output_local_aged;
  logic [NUM_PORTS-1:0] output_local_win;
  logic [NUM_PORTS-1:0] input_granted;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] granted_tail;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_req;

  // Request where the flit has a credit and its output VC is free or its own
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic credit_ok;
        logic vc_free;
        credit_ok = 1'b0;
        vc_free   = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (input_alloc_route_setup[port][vc][out]) begin
            credit_ok = credit_ok | credit_alloc_avail_setup[out][vc];
            vc_free   = vc_free | !output_held_q[out][vc];
          end
        end
        request[port][vc] = input_alloc_valid_setup[port][vc] && credit_ok &&
            (!input_alloc_head_setup[port][vc] || vc_free);
      end
    end
  end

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
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (input_pick[port][vc]) begin
          input_route[port] = input_route[port] | input_alloc_route_setup[port][vc];
          input_rotation[port] = input_rotation[port] | rotation_pick[port][vc];
          input_aged[port] = input_aged[port] | aged_q[port][vc];
          input_latency[port] = input_latency[port] | LATENCY_VCS[vc];
          input_urgency[port] = input_urgency[port] | input_alloc_urgency_setup[port][vc];
        end
      end
    end
  end

  // Pick one input per output
  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output_stage
    logic [NUM_PORTS-1:0] output_req;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_req
      assign output_req[port] = input_route[port][out];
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
    assign output_local_aged[out]  = ((output_pick[out] & input_aged) != '0);
  end

  // Rank the local winner against setup requests by aged bit, then distance
  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_distance
    logic [MAX_HOP_LIMIT-1:0] candidate_valid;
    logic [MAX_HOP_LIMIT-1:0] candidate_aged;

    // Distance 0 is the local winner, farther setup requests join with the bypass
    always_comb begin
      candidate_valid = '0;
      candidate_aged = '0;
      candidate_valid[0] = output_local_valid[out];
      candidate_aged[0] = output_local_aged[out];
    end

    // The nearest candidate wins unless a farther one is aged and it is not
    assign output_local_win[out] = candidate_valid[0] &&
        (candidate_aged[0] || ((candidate_valid & candidate_aged) == '0));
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

  // Spend credits and note tails per output VC
  always_comb begin
    alloc_credit_spend_setup = '0;
    granted_tail = '0;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (output_grant[out][port]) begin
          alloc_credit_spend_setup[out] = alloc_credit_spend_setup[out] | input_pick[port];
          granted_tail[out] = granted_tail[out] | (input_pick[port] & input_alloc_tail_setup[port]);
        end
      end
    end
  end

  // Claim the output VC with a head and release it with the tail
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      output_held_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (alloc_credit_spend_setup[out][vc]) begin
            output_held_q[out][vc] <= !granted_tail[out][vc];
          end
        end
      end
    end
  end

  // Age a head that had a credit and lost, for longer than its class threshold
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
          end else if (request[port][vc]) begin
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
