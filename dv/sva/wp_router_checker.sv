// Router checker

module wp_router_checker
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input logic                                                   clk_noc,
    input logic                                                   rst_noc_n,
    input rtr_cfg_t                                               regs_rtr_cfg,
    input link_t    [NUM_PORTS-1:0]                               link_rtr_flit,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                rtr_link_credit,
    input link_t    [NUM_PORTS-1:0]                               rtr_link_flit,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                link_rtr_credit,
    input ssr_t     [ NUM_DIRS-1:0]                               rtr_link_ssr,
    input ssr_t     [ NUM_DIRS-1:0][HOP_LIMIT-1:0]                link_rtr_ssr,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                rtr_link_token,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                link_rtr_token,
    input rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0]                input_alloc_front_setup,
    input rtr_cand_t [NUM_PORTS-1:0]                              alloc_setup_cand,
    input logic     [NUM_PORTS-1:0]                               setup_qualified,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_credit_spend_setup,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                alloc_token_spend_setup,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_credit_spend_setup,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_token_spend_setup,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_input_own_setup,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_input_grant_q,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                setup_alloc_aged_q,
    input logic     [NUM_PORTS-1:0][NUM_PORTS-1:0]                alloc_xbar_select_q,
    input logic     [ NUM_DIRS-1:0]                               bypass_input_pass_q,
    input logic     [ NUM_DIRS-1:0]                               bypass_expect_valid_q,
    input logic     [ NUM_DIRS-1:0]                               bypass_expect_cut_q,
    input vc_t      [ NUM_DIRS-1:0]                               bypass_expect_vc_q,
    input logic     [ NUM_DIRS-1:0]                               bypass_expect_head_q,
    input logic     [ NUM_DIRS-1:0]                               bypass_expect_tail_q,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][ CREDIT_W-1:0] credit_count_q,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                token_q,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0]                reserve_used_q
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned WAIT_W = AGING_W + 2;
  localparam int unsigned HOL_SLACK = 2 * (NUM_PORTS * NUM_VCS + 1) + 1;
  localparam bit HAS_BYPASS = (HOP_LIMIT > 1);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t advertised(int unsigned out);
    return (out == int'(PORT_LOCAL)) ? count_t'(EJECT_DEPTH) : count_t'(mesh_credits(HOP_LIMIT));
  endfunction

  function automatic int unsigned opposite(int unsigned dir);
    return (dir + 2) % NUM_DIRS;
  endfunction

  // Reference state rebuilt from the router ports
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_occupancy_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] landing_used_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] head_passed_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] credit_lent_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_lent_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_grant_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_grant_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] output_owner_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] eligible_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][WAIT_W-1:0] lost_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][AGING_W-1:0] wait_threshold_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] aged_wait_q;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] seen;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] written;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] freed;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] straight_back;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] refill;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sent;
  logic [NUM_PORTS-1:0] bypass_sent;
  logic [NUM_PORTS-1:0][PORT_W-1:0] sent_from;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] held_now;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_now;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_now;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] eligible;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_spend;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_spend;
  logic [NUM_PORTS-1:0][PORT_W-1:0] cand_port;
  rtr_front_t [NUM_PORTS-1:0] cand_front;
  logic [NUM_PORTS-1:0] cand_eligible;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] aged_wait;

  // Decode the flits on the links and the returns
  always_comb begin
    seen = '0;
    written = '0;
    sent = '0;
    bypass_sent = '0;
    sent_from = '0;
    freed = rtr_link_credit;
    straight_back = '0;
    refill = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (link_rtr_flit[port].valid) begin
        seen[port][link_rtr_flit[port].flit.vc] = 1'b1;
        if (port >= NUM_DIRS || !bypass_input_pass_q[port%NUM_DIRS]) begin
          written[port][link_rtr_flit[port].flit.vc] = 1'b1;
        end
      end
      if (rtr_link_flit[port].valid) sent[port][rtr_link_flit[port].flit.vc] = 1'b1;
      for (int unsigned source = 0; source < NUM_PORTS; source++) begin
        if (alloc_xbar_select_q[port][source]) sent_from[port] = PORT_W'(source);
      end
      if (port < NUM_DIRS && bypass_input_pass_q[opposite(port)]) begin
        bypass_sent[port] = rtr_link_flit[port].valid;
        sent_from[port]   = PORT_W'(opposite(port));
      end
    end
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        straight_back[dir][vc] = rtr_link_token[dir][vc] && bypass_input_pass_q[dir] &&
            (bypass_expect_vc_q[dir] == vc_t'(vc));
        refill[dir][vc] = rtr_link_token[dir][vc] && !straight_back[dir][vc];
        freed[dir][vc] = rtr_link_credit[dir][vc] || refill[dir][vc];
      end
    end
  end

  // Combine the spends of local and bypass grants
  always_comb begin
    credit_spend = alloc_credit_spend_setup;
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      credit_spend[dir] = alloc_credit_spend_setup[dir] | bypass_credit_spend_setup[dir];
    end
    token_spend = alloc_token_spend_setup | bypass_token_spend_setup;
  end

  // Rebuild what the allocator must see this cycle
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        held_now[out][vc] = output_open_q[out][vc];
        if (sent[out][vc]) begin
          held_now[out][vc] = !rtr_link_flit[out].flit.tail;
        end
        credit_now[out][vc] = (advertised(out) + count_t'(link_rtr_credit[out][vc])) >
            (credit_lent_q[out][vc] + count_t'(credit_grant_q[out][vc] && !sent[out][vc]) +
             count_t'(credit_grant_q[out][vc] && sent[out][vc]));
      end
    end
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        token_now[dir][vc] = HAS_BYPASS && ((!token_lent_q[dir][vc] && !token_grant_q[dir][vc]) ||
                                            link_rtr_token[dir][vc]);
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic has_credit;
        logic vc_free;
        has_credit = 1'b0;
        vc_free = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (input_alloc_front_setup[port][vc].plan.route[out]) begin
            has_credit = has_credit | credit_now[out][vc];
            vc_free = vc_free | !held_now[out][vc];
            if (out < NUM_DIRS && input_alloc_front_setup[port][vc].plan.hops > HOPS_W'(1)) begin
              has_credit = has_credit | token_now[out%NUM_DIRS][vc];
            end
          end
        end
        eligible[port][vc] = input_alloc_front_setup[port][vc].valid && has_credit &&
            (!input_alloc_front_setup[port][vc].head || vc_free);
      end
    end
  end

  // Look up the flit at the front of every candidate's VC
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      cand_port[out] = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (alloc_setup_cand[out].port[port]) cand_port[out] = PORT_W'(port);
      end
      cand_front[out] = input_alloc_front_setup[cand_port[out]][alloc_setup_cand[out].vc];
      cand_eligible[out] = eligible[cand_port[out]][alloc_setup_cand[out].vc];
    end
  end

  // Find the mesh output VCs that an aged head at the front of an input waits for
  always_comb begin
    aged_wait = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (setup_alloc_aged_q[port][vc] && input_alloc_front_setup[port][vc].valid &&
              input_alloc_front_setup[port][vc].head &&
              input_alloc_front_setup[port][vc].plan.route[dir]) begin
            aged_wait[dir][vc] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      aged_wait_q <= '0;
    end else begin
      aged_wait_q <= aged_wait;
    end
  end

  // Track buffers, landing slots, credits, tokens and packets
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      input_occupancy_q <= '0;
      landing_used_q <= '0;
      head_passed_q <= '0;
      credit_lent_q <= '0;
      token_lent_q <= '0;
      credit_grant_q <= '0;
      token_grant_q <= '0;
      input_open_q <= '0;
      output_open_q <= '0;
      output_owner_q <= '0;
    end else begin
      credit_grant_q <= credit_spend;
      token_grant_q  <= token_spend;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          input_occupancy_q[port][vc] <= input_occupancy_q[port][vc] +
              count_t'(written[port][vc]) - count_t'(freed[port][vc]);
          credit_lent_q[port][vc] <= credit_lent_q[port][vc] +
              count_t'(credit_grant_q[port][vc] && sent[port][vc]) -
              count_t'(link_rtr_credit[port][vc]);
          if (seen[port][vc]) begin
            input_open_q[port][vc] <= !link_rtr_flit[port].flit.tail;
          end
          if (sent[port][vc]) begin
            output_open_q[port][vc]  <= !rtr_link_flit[port].flit.tail;
            output_owner_q[port][vc] <= sent_from[port];
          end
        end
      end
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (written[dir][vc] && bypass_expect_cut_q[dir]) begin
            landing_used_q[dir][vc] <= 1'b1;
          end else if (refill[dir][vc]) begin
            landing_used_q[dir][vc] <= 1'b0;
          end
          if (seen[dir][vc] && !written[dir][vc] && link_rtr_flit[dir].flit.head) begin
            head_passed_q[dir][vc] <= !link_rtr_flit[dir].flit.tail;
          end else if (seen[dir][vc] && link_rtr_flit[dir].flit.tail) begin
            head_passed_q[dir][vc] <= 1'b0;
          end else if (seen[dir][vc] && written[dir][vc] && link_rtr_flit[dir].flit.head) begin
            head_passed_q[dir][vc] <= 1'b0;
          end
          if (token_grant_q[dir][vc] && sent[dir][vc] && !link_rtr_token[dir][vc]) begin
            token_lent_q[dir][vc] <= 1'b1;
          end else if (link_rtr_token[dir][vc] && !token_grant_q[dir][vc]) begin
            token_lent_q[dir][vc] <= 1'b0;
          end
        end
      end
    end
  end

  // Count consecutive cycles in which an eligible flit lost
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      eligible_q <= '0;
      lost_count_q <= '0;
      wait_threshold_q <= '0;
    end else begin
      eligible_q <= eligible;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (!eligible_q[port][vc] || alloc_input_grant_q[port][vc]) begin
            lost_count_q[port][vc] <= '0;
            wait_threshold_q[port][vc] <= regs_rtr_cfg.aging_threshold[vc[1]];
          end else begin
            lost_count_q[port][vc] <= lost_count_q[port][vc] + 1'b1;
            if (regs_rtr_cfg.aging_threshold[vc[1]] > wait_threshold_q[port][vc]) begin
              wait_threshold_q[port][vc] <= regs_rtr_cfg.aging_threshold[vc[1]];
            end
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    // Outputs are known after reset
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !$isunknown(
        rtr_link_flit[port].valid
    ) && !$isunknown(
        rtr_link_credit[port]
    ))
    else $error("router output %0d valid or credit unknown", port);

    // One flit per input and per output
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) $onehot0(
        alloc_input_grant_q[port]
    ) && $onehot0(
        alloc_xbar_select_q[port]
    ))
    else $error("port %0d granted more than once", port);

    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        (alloc_input_grant_q[port] != '0) == (((alloc_xbar_select_q >> port) &
        {NUM_PORTS{NUM_PORTS'(1)}}) != '0))
    else $error("input %0d grant does not match the crossbar", port);

    // A sent flit carries the VC that its input was granted, or passes in bypass
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        rtr_link_flit[port].valid && !bypass_sent[port] |->
        alloc_input_grant_q[sent_from[port]][rtr_link_flit[port].flit.vc])
    else $error("output %0d flit VC differs from the grant", port);

    // A qualified candidate is the front flit of its VC and holds its resources
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        setup_qualified[port] |-> $onehot(alloc_setup_cand[port].port) && cand_front[port].valid &&
        (cand_front[port].pos == alloc_setup_cand[port].pos) &&
        cand_front[port].plan.route[port] && (cand_front[port].head == alloc_setup_cand[port].head) &&
        (cand_front[port].tail == alloc_setup_cand[port].tail))
    else $error("output %0d qualified a candidate that is not at the front of its VC", port);

    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        setup_qualified[port] |-> cand_eligible[port])
    else $error("output %0d qualified a candidate without its credit, token or output VC", port);

    // Allocation marks exactly the VCs whose front flit is a registered
    // candidate, although it keeps its own copy of the fill and read position
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_own
      logic own_expected;

      always_comb begin
        own_expected = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (HAS_BYPASS && alloc_setup_cand[out].valid && alloc_setup_cand[out].port[port] &&
              (alloc_setup_cand[out].vc == vc_t'(vc)) && input_alloc_front_setup[port][vc].valid &&
              (input_alloc_front_setup[port][vc].pos == alloc_setup_cand[out].pos)) begin
            own_expected = 1'b1;
          end
        end
      end

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          alloc_input_own_setup[port][vc] == own_expected)
      else $error("input %0d VC %0d front flit marked as its candidate wrongly", port, vc);
    end

    // Cover a candidate that fails qualification
    cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
        alloc_setup_cand[port].valid && !setup_qualified[port]);

    // The decision spends at most one resource per output
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) $onehot0(
        {credit_spend[port], (port < NUM_DIRS) ? token_spend[port%NUM_DIRS] : '0}
    ))
    else $error("output %0d spent more than one credit or token", port);

    if (port < NUM_DIRS) begin : gen_spend_once
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          ((alloc_credit_spend_setup[port] | alloc_token_spend_setup[port]) &
           (bypass_credit_spend_setup[port] | bypass_token_spend_setup[port])) == '0)
      else $error("output %0d spent a resource for a local and a passing flit", port);
    end

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_vc
      // No flit is written into a full buffer
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          written[port][vc] |->
          (input_occupancy_q[port][vc] - count_t'(freed[port][vc])) < count_t'(VC_DEPTH))
      else $error("input %0d VC %0d written while full", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          freed[port][vc] |-> input_occupancy_q[port][vc] != '0)
      else $error("input %0d VC %0d returned a slot of an empty buffer", port, vc);

      // No flit leaves without a credit or token of the receiver
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          sent[port][vc] |-> credit_grant_q[port][vc] ||
          (port < NUM_DIRS && token_grant_q[port%NUM_DIRS][vc]))
      else $error("output %0d VC %0d sent without a registered credit or token", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          link_rtr_credit[port][vc] |-> credit_lent_q[port][vc] != '0)
      else $error("output %0d VC %0d got a credit it did not lend", port, vc);

      // Credit counters match the grants, the links and the hand-backs
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          count_t'(credit_count_q[port][vc]) + credit_lent_q[port][vc] +
          count_t'(credit_grant_q[port][vc]) == advertised(
          port
      ))
      else $error("output %0d VC %0d credit counter disagrees with the links", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          credit_spend[port][vc] |-> (credit_count_q[port][vc] != '0) || link_rtr_credit[port][vc])
      else $error("output %0d VC %0d credit spent below zero", port, vc);

      // Packets stay contiguous on every VC
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          seen[port][vc] |-> link_rtr_flit[port].flit.head == !input_open_q[port][vc])
      else $error("input %0d VC %0d packet not contiguous", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          sent[port][vc] && output_open_q[port][vc] |->
          !rtr_link_flit[port].flit.head && (sent_from[port] == output_owner_q[port][vc]))
      else $error("output %0d VC %0d interleaved two packets", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          sent[port][vc] && !output_open_q[port][vc] |-> rtr_link_flit[port].flit.head)
      else $error("output %0d VC %0d sent a body flit without its head", port, vc);

      // Grants go only to eligible flits, and an eligible flit wins within the bound
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          alloc_input_grant_q[port][vc] |-> eligible_q[port][vc])
      else $error("input %0d VC %0d granted without credit or free output VC", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          int'(lost_count_q[port][vc]) <= int'(wait_threshold_q[port][vc]) + int'(HOL_SLACK))
      else $error("input %0d VC %0d head-of-line bound exceeded", port, vc);

      // An aged VC was not granted in the cycle before, so its front flit is the head register
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          setup_alloc_aged_q[port][vc] |-> !alloc_input_grant_q[port][vc])
      else $error("input %0d VC %0d aged while its grant is in traversal", port, vc);
    end
  end

  if (HAS_BYPASS) begin : gen_bypass
    for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : gen_dir
      localparam int unsigned OUT_DIR = (dir + 2) % NUM_DIRS;

      // Bypass agreement: the flit on an input link is the one this router expects
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          link_rtr_flit[dir].valid |-> bypass_expect_valid_q[dir] &&
          (link_rtr_flit[dir].flit.vc == bypass_expect_vc_q[dir]) &&
          (link_rtr_flit[dir].flit.head == bypass_expect_head_q[dir]) &&
          (link_rtr_flit[dir].flit.tail == bypass_expect_tail_q[dir]))
      else
        $error(
            "input %0d received a flit (vc %0d head %0b tail %0b) it did not expect",
            dir,
            link_rtr_flit[dir].flit.vc,
            link_rtr_flit[dir].flit.head,
            link_rtr_flit[dir].flit.tail
        );

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          bypass_input_pass_q[dir] |-> bypass_expect_valid_q[dir] && !bypass_expect_cut_q[dir])
      else $error("input %0d passes a flit it also lands", dir);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          bypass_input_pass_q[dir] |-> rtr_link_flit[OUT_DIR] == link_rtr_flit[dir])
      else $error("input %0d passing flit does not leave on output %0d", dir, OUT_DIR);

      // No head passes while an aged head here waits for its output VC
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          bypass_input_pass_q[dir] && bypass_expect_head_q[dir] |->
          !aged_wait_q[OUT_DIR][bypass_expect_vc_q[dir]])
      else $error("input %0d passed a head while an aged head waits for output %0d VC %0d", dir,
                  OUT_DIR, bypass_expect_vc_q[dir]);

      for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_vc
        // Landing slots: a flit cut short finds the slot free, and a freed slot refills it first
        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            written[dir][vc] && bypass_expect_cut_q[dir] |-> !landing_used_q[dir][vc])
        else $error("input %0d VC %0d cut short onto a landing slot in use", dir, vc);

        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            written[dir][vc] && !bypass_expect_cut_q[dir] |->
            (input_occupancy_q[dir][vc] - count_t'(freed[dir][vc]) -
             count_t'(landing_used_q[dir][vc] && !refill[dir][vc])) <
            count_t'(mesh_credits(HOP_LIMIT)))
        else $error("input %0d VC %0d written beyond its credits", dir, vc);

        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            rtr_link_credit[dir][vc] |-> !landing_used_q[dir][vc])
        else $error("input %0d VC %0d returned a credit before refilling the landing slot", dir,
                    vc);

        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            refill[dir][vc] |-> landing_used_q[dir][vc])
        else $error("input %0d VC %0d returned a landing token it does not hold", dir, vc);

        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            landing_used_q[dir][vc] == (reserve_used_q[dir][vc] || refill[dir][vc]))
        else $error("input %0d VC %0d landing slot state disagrees with the links", dir, vc);

        // Landing tokens: held, granted or lent, exactly once
        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            int'(token_q[OUT_DIR][vc]) + int'(token_grant_q[OUT_DIR][vc]) +
            int'(token_lent_q[OUT_DIR][vc]) == 1)
        else $error("output %0d VC %0d landing token counted %0d times", OUT_DIR, vc,
                    int'(token_q[OUT_DIR][vc]) + int'(token_grant_q[OUT_DIR][vc]) +
                    int'(token_lent_q[OUT_DIR][vc]));

        assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
            token_spend[OUT_DIR][vc] |-> token_q[OUT_DIR][vc] || link_rtr_token[OUT_DIR][vc])
        else $error("output %0d VC %0d spent a landing token it does not hold", OUT_DIR, vc);

        // Cover the cut-short cases
        cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
            written[dir][vc] && bypass_expect_cut_q[dir]);

        cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
            written[dir][vc] && bypass_expect_cut_q[dir] &&
            (input_occupancy_q[dir][vc] - count_t'(freed[dir][vc]) == count_t'(VC_DEPTH - 1)));

        cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
            written[dir][vc] && bypass_expect_cut_q[dir] && !link_rtr_flit[dir].flit.head &&
            head_passed_q[dir][vc]);

        cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
            written[dir][vc] && bypass_expect_cut_q[dir] && link_rtr_flit[dir].flit.head &&
            aged_wait_q[OUT_DIR][vc]);
      end

      // Cover a granted link left unused
      cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
          bypass_input_pass_q[dir] && !link_rtr_flit[dir].valid);

      // Cover an aged farther request that outranks a nearer one on the outgoing link
      for (genvar far = 1; far < HOP_LIMIT; far++) begin : gen_far
        logic far_wins;
        always_comb begin
          ssr_t request;
          request = link_rtr_ssr[dir][far-1];
          far_wins = request.valid && request.aged && (request.hops > HOPS_W'(far)) &&
              rtr_link_ssr[OUT_DIR].valid && !rtr_link_ssr[OUT_DIR].aged;
          for (int unsigned near = 1; near < far; near++) begin
            if (link_rtr_ssr[dir][near-1].valid && link_rtr_ssr[dir][near-1].aged &&
                (link_rtr_ssr[dir][near-1].hops > HOPS_W'(near))) begin
              far_wins = 1'b0;
            end
          end
        end

        cover property (@(posedge clk_noc) disable iff (!rst_noc_n) far_wins);
      end
    end
  end

endmodule
