// Router VC and switch allocator

module wp_router_alloc
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                                  clk_noc,
    input  logic                                                  rst_noc_n,
    input  rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0]               input_alloc_front_setup,
    input  rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0]               input_alloc_ahead,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_alloc_avail_setup,
    input  logic       [ NUM_DIRS-1:0][NUM_VCS-1:0]               credit_alloc_token_setup,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] credit_alloc_count_q,
    input  logic       [ NUM_DIRS-1:0][NUM_VCS-1:0]               credit_alloc_token_q,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               credit_alloc_due_q,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               setup_alloc_held_q,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               setup_alloc_aged_q,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               setup_alloc_eligible_setup,
    input  logic       [NUM_PORTS-1:0]                            setup_alloc_vc_ok,
    input  logic       [ NUM_DIRS-1:0]                            bypass_alloc_hint_q,
    input  link_t      [NUM_PORTS-1:0]                            link_alloc_flit,
    input  logic       [ NUM_DIRS-1:0]                            bypass_alloc_pass_q,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               setup_alloc_grant_q,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               alloc_input_own_setup,
    output rtr_cand_t  [NUM_PORTS-1:0]                            alloc_setup_cand
);

  localparam int unsigned NUM_REQ = NUM_PORTS * NUM_VCS;
  localparam int unsigned FILL_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned KEY_W = 2 + URGENCY_W;
  localparam logic [NUM_VCS-1:0] LATENCY_VCS = 4'b0011;

  // What allocation sees of every input VC and output VC
  rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0] flit;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] flit_aged;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_left;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_left;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] return_due;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_held;
  logic pick_keep;

  // Requests and their rank
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] request;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] high;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_req;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_next;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_turn;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_pick;
  logic [NUM_REQ-1:0] rotation_pointer;
  logic [NUM_REQ-1:0] rotation_base_q;
  logic [NUM_REQ-1:0] rotation_held_q;
  logic [NUM_REQ-1:0] rotation_offer_q;
  logic rotation_keep_q;
  logic [NUM_REQ-1:0][KEY_W-1:0] offer_key;
  logic [NUM_REQ-1:0] offer_known;
  logic [NUM_REQ-1:0][TIME_W-1:0] offer_time;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] time_before;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] vc_outrank;
  logic [NUM_REQ-1:0][NUM_REQ-1:0] vc_earlier;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_rank_req;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_time_req;

  // Both arbitration stages
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_pick;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] picked;
  rtr_front_t [NUM_PORTS-1:0] input_flit;
  vc_t [NUM_PORTS-1:0] input_vc;
  logic [NUM_PORTS-1:0] input_aged;
  logic [NUM_PORTS-1:0] input_won;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_rank_req;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_time_req;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_pick;
  rtr_cand_t [NUM_PORTS-1:0] cand_next;

  if (HOP_LIMIT > 1) begin : gen_ahead
    rtr_cand_t [NUM_PORTS-1:0] cand_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0] own_vc_q;
    rtr_pos_t [NUM_PORTS-1:0] own_pos_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][FILL_W-1:0] fill_q;
    rtr_pos_t [NUM_PORTS-1:0][NUM_VCS-1:0] read_pos_q;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0] arrive;
    logic [NUM_PORTS-1:0] pick_behind_q;
    logic [NUM_PORTS-1:0] pick_stored_q;
    logic [NUM_PORTS-1:0] input_front;
    logic [NUM_PORTS-1:0] cand_applies;
    logic front_unused;

    // Register where every input pick stands. The landing flit is the only
    // one offered without an injection time.
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        pick_behind_q <= '0;
        pick_stored_q <= '0;
      end else begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          pick_behind_q[port] <= ((input_pick[port] & alloc_input_own_setup[port]) != '0);
          pick_stored_q[port] <= input_flit[port].time_known ||
              ((input_pick[port] & arrive[port]) != '0);
        end
      end
    end

    // Find the inputs whose candidate is its VC's front flit
    always_comb begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        input_front[port] = pick_stored_q[port] &&
            (!pick_behind_q[port] || (setup_alloc_grant_q[port] != '0));
      end
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        cand_applies[out] = cand_q[out].valid && ((cand_q[out].port & input_front) != '0) &&
            setup_alloc_vc_ok[out];
      end
    end

    // Let a candidate spend, claim or release only where it is its VC's front
    // flit and finds its output VC as qualification needs. Any other candidate
    // cannot qualify, and its spend would show an eligible flit's credit as
    // taken, or its claim would hide the real owner from its body flits.
    always_comb begin
      token_left = credit_alloc_token_q;
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          logic here;
          logic token;
          here  = cand_applies[out] && (cand_q[out].vc == vc_t'(vc));
          token = 1'b0;
          if (out < NUM_DIRS) begin
            token = here && (cand_q[out].plan.hops > hops_t'(1)) &&
                credit_alloc_token_q[out%NUM_DIRS][vc];
            token_left[out%NUM_DIRS][vc] = credit_alloc_token_q[out%NUM_DIRS][vc] && !token;
          end
          if (here && !token) begin
            credit_left[out][vc] = (credit_alloc_count_q[out][vc] > CREDIT_W'(1));
          end else begin
            credit_left[out][vc] = (credit_alloc_count_q[out][vc] != '0);
          end
          if (here) begin
            output_held[out][vc] = !cand_q[out].tail;
          end else begin
            output_held[out][vc] = setup_alloc_held_q[out][vc];
          end
        end
      end
    end

    // Note the flits written into every input VC, as the input unit does
    always_comb begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          arrive[port][vc] = link_alloc_flit[port].valid &&
              (link_alloc_flit[port].flit.vc == vc_t'(vc));
          if (port < NUM_DIRS) begin
            arrive[port][vc] = arrive[port][vc] && !bypass_alloc_pass_q[port%NUM_DIRS];
          end
        end
      end
    end

    // Keep a copy of every VC's fill and read position beside the allocator,
    // so the candidate check reads flops rather than the input unit's front
    // flit, which lies behind the large fanout of the grant in that unit.
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        fill_q <= '0;
        read_pos_q <= '0;
      end else begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
            if (arrive[port][vc] && !setup_alloc_grant_q[port][vc]) begin
              fill_q[port][vc] <= fill_q[port][vc] + 1'b1;
            end else if (!arrive[port][vc] && setup_alloc_grant_q[port][vc]) begin
              fill_q[port][vc] <= fill_q[port][vc] - 1'b1;
            end
            if (setup_alloc_grant_q[port][vc]) begin
              read_pos_q[port][vc] <= read_pos_q[port][vc] + 1'b1;
            end
          end
        end
      end
    end

    // Find the VCs whose front flit is this cycle's candidate. Each input has
    // at most one candidate, kept per input beside the candidate register so
    // the check needs no search over the outputs.
    always_comb begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (setup_alloc_grant_q[port][vc]) begin
            alloc_input_own_setup[port][vc] = own_vc_q[port][vc] &&
                (fill_q[port][vc] > FILL_W'(1)) &&
                (read_pos_q[port][vc] + 1'b1 == own_pos_q[port]);
          end else begin
            alloc_input_own_setup[port][vc] = own_vc_q[port][vc] &&
                (fill_q[port][vc] != '0) && (read_pos_q[port][vc] == own_pos_q[port]);
          end
        end
      end
    end

    // Start a flit behind its own candidate without the aged bit
    assign flit = input_alloc_ahead;
    assign flit_aged = setup_alloc_aged_q & ~alloc_input_own_setup;
    assign return_due = credit_alloc_due_q;

    // Hold the rotation pick while it waits at the front of its VC, aged and
    // holding its resources, and has not yet become a candidate. Moving past it
    // would cost it a whole rotation when only the candidate beside it blocked it.
    // The input picks are split off first, so only the output picks remain late.
    always_comb begin
      pick_keep = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        logic [NUM_VCS-1:0] waiting;
        logic passed_over;
        logic input_choice;
        waiting = rotation_turn[port] & flit_aged[port] & setup_alloc_eligible_setup[port];
        passed_over = ((waiting & ~input_pick[port]) != '0);
        input_choice = ((waiting & input_pick[port]) != '0);
        pick_keep = pick_keep | passed_over | (input_choice && !input_won[port]);
      end
    end

    // Register the candidates of the next setup cycle
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        cand_q <= '0;
        own_vc_q <= '0;
        own_pos_q <= '0;
      end else begin
        cand_q <= cand_next;
        own_vc_q <= picked;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          own_pos_q[port] <= input_flit[port].pos;
        end
      end
    end

    assign alloc_setup_cand = cand_q;
    assign front_unused = ^{
        input_alloc_front_setup,
        credit_alloc_avail_setup,
        credit_alloc_token_setup,
        link_alloc_flit
    };
  end else begin : gen_now
    logic ahead_unused;

    // Allocate in the setup cycle from the current state and returns
    assign flit = input_alloc_front_setup;
    assign flit_aged = setup_alloc_aged_q;
    assign credit_left = credit_alloc_avail_setup;
    assign token_left = credit_alloc_token_setup;
    assign return_due = '0;
    assign output_held = setup_alloc_held_q;
    assign alloc_input_own_setup = '0;
    assign pick_keep = 1'b0;
    assign alloc_setup_cand = cand_next;
    assign ahead_unused = ^{
        input_alloc_ahead,
        credit_alloc_count_q,
        credit_alloc_token_q,
        credit_alloc_due_q,
        setup_alloc_eligible_setup,
        setup_alloc_vc_ok,
        link_alloc_flit,
        bypass_alloc_pass_q,
        setup_alloc_grant_q,
        picked
    };
  end

  // Offer each flit and rank its resources
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic holds;
        logic due;
        logic held;
        logic hinted;
        holds = 1'b0;
        due = 1'b0;
        held = 1'b0;
        hinted = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (flit[port][vc].plan.route[out]) begin
            holds = holds | credit_left[out][vc];
            due   = due | return_due[out][vc];
            held  = held | output_held[out][vc];
          end
        end
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (flit[port][vc].plan.route[dir]) begin
            holds  = holds | (token_left[dir][vc] && (flit[port][vc].plan.hops > hops_t'(1)));
            hinted = hinted | bypass_alloc_hint_q[dir];
          end
        end
        request[port][vc] = flit[port][vc].valid && (!flit[port][vc].head || !held) &&
            !(hinted && !LATENCY_VCS[vc] && !flit_aged[port][vc]) && (HOP_LIMIT > 1 || holds);
        high[port][vc] = holds || due;
      end
    end
  end

  // Pick the next aged request of the whole router one cycle ahead
  assign rotation_req = request & high & flit_aged;

  // Apply the last keep decision here, one cycle after it was made. The
  // decision ends the allocation path, so it is registered alone rather than
  // enabling the pick and pointer registers. The pointer moves past a new pick
  // that is taken up, as in a plain round-robin arbiter.
  assign rotation_turn = rotation_keep_q ? rotation_held_q : rotation_offer_q;
  assign rotation_pointer = (rotation_keep_q || (rotation_offer_q == '0)) ? rotation_base_q :
      {rotation_offer_q[NUM_REQ-2:0], rotation_offer_q[NUM_REQ-1]};
  assign rotation_next = NUM_REQ'(round_robin_pick(pick_req_t'(rotation_req),
                                                   pick_req_t'(rotation_pointer)));

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      rotation_keep_q <= 1'b1;
      rotation_base_q <= NUM_REQ'(1);
      rotation_held_q <= '0;
      rotation_offer_q <= '0;
    end else begin
      rotation_keep_q <= pick_keep;
      rotation_base_q <= rotation_pointer;
      rotation_held_q <= rotation_turn;
      rotation_offer_q <= rotation_next;
    end
  end

  assign rotation_pick = rotation_turn & rotation_req;

  // Gather the order key and injection time of every offered flit. Aged
  // flits ignore class and urgency.
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (flit_aged[port][vc]) begin
          offer_key[port*NUM_VCS+vc] = {1'b1, 1'b0, {URGENCY_W{1'b0}}};
        end else begin
          offer_key[port*NUM_VCS+vc] = {1'b0, LATENCY_VCS[vc], flit[port][vc].plan.urgency};
        end
        offer_known[port*NUM_VCS+vc] = flit[port][vc].time_known;
        offer_time[port*NUM_VCS+vc]  = flit[port][vc].inject_time;
      end
    end
  end

  // Compare the injection times of every pair of offered flits modulo
  // 2^TIME_W, one subtraction per pair, a flit without a time last. The times
  // are read before either arbitration stage, so no compare follows a pick.
  always_comb begin
    time_before = '0;
    for (int unsigned first = 0; first < NUM_REQ; first++) begin
      for (int unsigned second = first + 1; second < NUM_REQ; second++) begin
        logic [TIME_W-1:0] lead;
        lead = offer_time[second] - offer_time[first];
        time_before[first][second] = offer_known[first] &&
            (!offer_known[second] || (!lead[TIME_W-1] && (lead != '0)));
        time_before[second][first] = offer_known[second] &&
            (!offer_known[first] || (lead[TIME_W-1] && (lead[TIME_W-2:0] != '0)));
      end
    end
  end

  // Order every pair of offered flits: held resource, then the rotation pick,
  // then the key. Among equals the earlier injection wins unless the flit it
  // beats is aged.
  always_comb begin
    for (int unsigned first = 0; first < NUM_REQ; first++) begin
      for (int unsigned second = 0; second < NUM_REQ; second++) begin
        logic first_high;
        logic second_high;
        logic first_rotation;
        logic second_rotation;
        logic top_above;
        logic top_same;
        first_high = high[first/NUM_VCS][first%NUM_VCS];
        second_high = high[second/NUM_VCS][second%NUM_VCS];
        first_rotation = rotation_pick[first/NUM_VCS][first%NUM_VCS];
        second_rotation = rotation_pick[second/NUM_VCS][second%NUM_VCS];
        top_above = (first_high && !second_high) ||
            ((first_high == second_high) && first_rotation && !second_rotation);
        top_same = (first_high == second_high) && (first_rotation == second_rotation);
        vc_outrank[first][second] = top_above ||
            (top_same && (offer_key[first] > offer_key[second]));
        vc_earlier[first][second] = top_same && (offer_key[first] == offer_key[second]) &&
            !flit_aged[second/NUM_VCS][second%NUM_VCS] && time_before[first][second];
      end
    end
  end

  // Keep at every input the requests that no other request of the input
  // outranks, and of those the ones that no equal request precedes in time
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned index = 0; index < NUM_VCS; index++) begin
        input_rank_req[port][index] = request[port][index];
        input_time_req[port][index] = request[port][index];
        for (int unsigned other = 0; other < NUM_VCS; other++) begin
          if (request[port][other] &&
              vc_outrank[port*NUM_VCS+other][port*NUM_VCS+index]) begin
            input_rank_req[port][index] = 1'b0;
            input_time_req[port][index] = 1'b0;
          end
          if (request[port][other] &&
              vc_earlier[port*NUM_VCS+other][port*NUM_VCS+index]) begin
            input_time_req[port][index] = 1'b0;
          end
        end
      end
    end
  end

  // Pick one VC per input
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input_stage
    wp_router_prio_arb #(
        .NUM_REQ(NUM_VCS)
    ) u_input_arb (
        .clk_noc  (clk_noc),
        .rst_noc_n(rst_noc_n),
        .rank_req (input_rank_req[port]),
        .time_req (input_time_req[port]),
        .advance  (input_won[port]),
        .grant    (input_pick[port])
    );
  end

  // Carry the picked VC's flit to the output stage
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      input_flit[port] = '0;
      input_vc[port] = '0;
      input_aged[port] = 1'b0;
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (input_pick[port][vc]) begin
          input_flit[port] = input_flit[port] | flit[port][vc];
          input_vc[port] = input_vc[port] | vc_t'(vc);
          input_aged[port] = input_aged[port] | flit_aged[port][vc];
        end
      end
    end
  end

  // Rank the picked flits at every output. A picked flit drops out where a
  // flit picked at another input for the same output outranks it, and leaves
  // the time tier where one precedes it. The pair order is formed before the
  // input picks, which only select it here, first per input and then across
  // the inputs.
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      logic [NUM_PORTS-1:0][NUM_REQ-1:0] pick_outranks;
      logic [NUM_PORTS-1:0][NUM_REQ-1:0] pick_precedes;
      for (int unsigned other = 0; other < NUM_PORTS; other++) begin
        for (int unsigned target = 0; target < NUM_REQ; target++) begin
          pick_outranks[other][target] = 1'b0;
          pick_precedes[other][target] = 1'b0;
          for (int unsigned other_vc = 0; other_vc < NUM_VCS; other_vc++) begin
            if (xy_path(out, other) && input_pick[other][other_vc] &&
                flit[other][other_vc].plan.route[out]) begin
              pick_outranks[other][target] = pick_outranks[other][target] |
                  vc_outrank[other*NUM_VCS+other_vc][target];
              pick_precedes[other][target] = pick_precedes[other][target] |
                  vc_earlier[other*NUM_VCS+other_vc][target];
            end
          end
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        output_rank_req[out][port] = 1'b0;
        output_time_req[out][port] = 1'b0;
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          logic rank_lost;
          logic time_lost;
          rank_lost = 1'b0;
          time_lost = 1'b0;
          for (int unsigned other = 0; other < NUM_PORTS; other++) begin
            if (other != port) begin
              rank_lost = rank_lost | pick_outranks[other][port*NUM_VCS+vc];
              time_lost = time_lost | pick_precedes[other][port*NUM_VCS+vc];
            end
          end
          if (xy_path(out, port) && input_pick[port][vc] && flit[port][vc].plan.route[out]) begin
            output_rank_req[out][port] = !rank_lost;
            output_time_req[out][port] = !rank_lost && !time_lost;
          end
        end
      end
    end
  end

  // Pick one input per output
  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output_stage
    wp_router_prio_arb #(
        .NUM_REQ(NUM_PORTS)
    ) u_output_arb (
        .clk_noc  (clk_noc),
        .rst_noc_n(rst_noc_n),
        .rank_req (output_rank_req[out]),
        .time_req (output_time_req[out]),
        .advance  (output_pick[out] != '0),
        .grant    (output_pick[out])
    );
  end

  // Note which inputs and VCs won an output
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      input_won[port] = 1'b0;
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        input_won[port] = input_won[port] | output_pick[out][port];
      end
      picked[port] = input_won[port] ? input_pick[port] : '0;
    end
  end

  // Describe the winner of every output with an AND-OR select
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      rtr_front_t winner;
      vc_t winner_vc;
      logic winner_aged;
      winner = '0;
      winner_vc = '0;
      winner_aged = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (output_pick[out][port]) begin
          winner = winner | input_flit[port];
          winner_vc = winner_vc | input_vc[port];
          winner_aged = winner_aged | input_aged[port];
        end
      end
      cand_next[out].valid = (output_pick[out] != '0);
      cand_next[out].port = output_pick[out];
      cand_next[out].vc = winner_vc;
      cand_next[out].pos = winner.pos;
      cand_next[out].head = winner.head;
      cand_next[out].tail = winner.tail;
      cand_next[out].aged = winner_aged;
      cand_next[out].plan = winner.plan;
    end
  end

endmodule
