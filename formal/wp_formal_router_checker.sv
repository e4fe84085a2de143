// Router port properties for the proofs

module wp_formal_router_checker
  import wp_pkg::*;
  import wp_formal_pkg::*;
#(
    parameter int unsigned MESH_X    = 4,
    parameter int unsigned MESH_Y    = 1,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input logic                                    clk_noc,
    input logic                                    rst_noc_n,
    input coord_t                                  router_x,
    input coord_t                                  router_y,
    input rtr_cfg_t                                regs_rtr_cfg,
    input link_t    [NUM_PORTS-1:0]                link_rtr_flit,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0] rtr_link_credit,
    input link_t    [NUM_PORTS-1:0]                rtr_link_flit,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0] link_rtr_credit,
    input ssr_t     [ NUM_DIRS-1:0]                rtr_link_ssr,
    input ssr_t     [ NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_ssr,
    input logic     [ NUM_DIRS-1:0][  NUM_VCS-1:0] rtr_link_token,
    input logic     [ NUM_DIRS-1:0]                router_pass_q,
    input vc_t      [ NUM_DIRS-1:0]                router_pass_vc_q,
    input logic     [ NUM_DIRS-1:0]                router_expect_valid_q,
    input logic     [ NUM_DIRS-1:0]                router_expect_cut_q,
    input logic     [ NUM_DIRS-1:0]                router_expect_head_q,
    input logic     [ NUM_DIRS-1:0]                router_expect_tail_q
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned WAIT_W = AGING_W + 2;
  localparam int unsigned CLAIM_W = 4;
  localparam logic BYPASS = HOP_LIMIT > 1;

  // Lost cycles allowed after aging: two per pick plus the stale pick where allocation
  // runs a cycle ahead
  localparam int unsigned HOL_ROTATION_LOSSES =
      (HOP_LIMIT > 1) ? 2 * HOL_ROTATION + 1 : HOL_ROTATION;

  localparam int unsigned NUM_CANDIDATES = HOP_LIMIT + 1;
  localparam coord_table_t COLUMN = column_table(MESH_X);
  localparam coord_table_t ROW = row_table(MESH_X);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [CLAIM_W-1:0] claim_t;
  typedef logic [NUM_CANDIDATES-1:0] candidate_t;
  typedef logic [HOPS_W-1:0] hops_t;

  function automatic count_t output_advertised(int unsigned port);
    return (port == int'(PORT_LOCAL)) ? count_t'(EJECT_DEPTH) : count_t'(mesh_credits(HOP_LIMIT));
  endfunction

  // Top-ranked candidate: aged first, then the lowest distance
  function automatic candidate_t top_candidate(candidate_t valid, candidate_t aged);
    candidate_t pool;
    pool = ((valid & aged) != '0) ? (valid & aged) : valid;
    return pool & (~pool + 1'b1);
  endfunction

  function automatic logic flit_matches(flit_t flit, ssr_t request);
    return (flit.vc == request.vc) && (flit.head == request.head) && (flit.tail == request.tail);
  endfunction

  // Setup requests that want each link, ranked the way both ends rank them
  ssr_t [NUM_DIRS-1:0] out_top;
  ssr_t [NUM_DIRS-1:0] out_top_q;
  hops_t [NUM_DIRS-1:0] out_top_distance;
  hops_t [NUM_DIRS-1:0] out_top_distance_q;
  logic [NUM_DIRS-1:0] out_top_passing_q;
  logic [NUM_DIRS-1:0] out_top_stops_next_q;
  ssr_t [NUM_DIRS-1:0] in_top;
  ssr_t [NUM_DIRS-1:0] in_top_q;
  hops_t [NUM_DIRS-1:0] in_top_distance;
  hops_t [NUM_DIRS-1:0] in_top_distance_q;
  logic [NUM_DIRS-1:0] in_top_stops_q;

  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      candidate_t out_valid;
      candidate_t out_aged;
      candidate_t out_pick;
      candidate_t in_valid;
      candidate_t in_aged;
      candidate_t in_pick;
      ssr_t [NUM_CANDIDATES-1:0] out_candidate;
      ssr_t [NUM_CANDIDATES-1:0] in_candidate;

      // Sender view: own local winner at distance 0, upstream requests that pass this router
      out_candidate[0] = rtr_link_ssr[dir];
      out_valid[0] = BYPASS && rtr_link_ssr[dir].valid;
      out_aged[0] = rtr_link_ssr[dir].aged;
      in_candidate[0] = '0;
      in_valid[0] = 1'b0;
      in_aged[0] = 1'b0;
      for (int unsigned distance = 1; distance <= HOP_LIMIT; distance++) begin
        ssr_t passing;
        ssr_t arriving;
        passing = link_rtr_ssr[opposite(dir)][distance-1];
        arriving = link_rtr_ssr[dir][distance-1];
        out_candidate[distance] = passing;
        out_valid[distance] = BYPASS && passing.valid && (int'(passing.hops) > int'(distance));
        out_aged[distance] = passing.aged;
        in_candidate[distance] = arriving;
        in_valid[distance] = BYPASS && arriving.valid && (int'(arriving.hops) >= int'(distance));
        in_aged[distance] = arriving.aged;
      end

      out_pick = top_candidate(out_valid, out_aged);
      in_pick = top_candidate(in_valid, in_aged);
      out_top[dir] = '0;
      in_top[dir] = '0;
      out_top_distance[dir] = '0;
      in_top_distance[dir] = '0;
      for (int unsigned distance = 0; distance <= HOP_LIMIT; distance++) begin
        if (out_pick[distance]) begin
          out_top[dir] = out_candidate[distance];
          out_top_distance[dir] = hops_t'(distance);
        end
        if (in_pick[distance]) begin
          in_top[dir] = in_candidate[distance];
          in_top_distance[dir] = hops_t'(distance);
        end
      end
      out_top[dir].valid = out_pick != '0;
      in_top[dir].valid = in_pick != '0;
    end
  end

  // The registered distance tells whether the top request passes, stops next or stops here
  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      out_top_passing_q[dir] = out_top_distance_q[dir] != '0;
      out_top_stops_next_q[dir] = out_top_q[dir].hops == out_top_distance_q[dir] + hops_t'(1);
      in_top_stops_q[dir] = in_top_q[dir].hops == in_top_distance_q[dir];
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      out_top_q          <= '0;
      out_top_distance_q <= '0;
      in_top_q           <= '0;
      in_top_distance_q  <= '0;
    end else begin
      out_top_q          <= out_top;
      out_top_distance_q <= out_top_distance;
      in_top_q           <= in_top;
      in_top_distance_q  <= in_top_distance;
    end
  end

  // Flits that cross this router in their traversal cycle
  logic [NUM_DIRS-1:0] pass_out;
  logic [NUM_PORTS-1:0] pass_in;

  always_comb begin
    pass_in = '0;
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      pass_out[dir] = rtr_link_flit[dir].valid && out_top_q[dir].valid && out_top_passing_q[dir];
    end
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      pass_in[dir] = pass_out[opposite(dir)];
    end
  end

  // Buffer occupancy and outstanding credits
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_occupancy_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_occupancy_d;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] output_outstanding_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] output_outstanding_d;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] input_arrive;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] input_write;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] input_refill;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] input_free;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] output_send;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] output_spend;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        logic token;
        logic straight_back;
        input_arrive[p][v] = link_rtr_flit[p].valid && (link_rtr_flit[p].flit.vc == vc_t'(v));
        output_send[p][v] = rtr_link_flit[p].valid && (rtr_link_flit[p].flit.vc == vc_t'(v));
        input_write[p][v] = input_arrive[p][v] && !pass_in[p];

        // A token in the traversal cycle of a registered pass is the straight-back return,
        // whether or not the flit came, and any other token refills a freed slot
        token = (p < NUM_DIRS) && BYPASS && rtr_link_token[p%NUM_DIRS][v];
        straight_back = (p < NUM_DIRS) && router_pass_q[p%NUM_DIRS] &&
            (router_pass_vc_q[p%NUM_DIRS] == vc_t'(v));
        input_refill[p][v] = token && !straight_back;
        input_free[p][v] = rtr_link_credit[p][v] || input_refill[p][v];
        input_occupancy_d[p][v] = input_occupancy_q[p][v] + count_t'(input_write[p][v]) -
            count_t'(rtr_link_credit[p][v]) - count_t'(input_refill[p][v]);

        // A flit spends a credit where it stops at the next router, else the landing token
        if (p == int'(PORT_LOCAL) || !BYPASS) output_spend[p][v] = output_send[p][v];
        else
          output_spend[p][v] = output_send[p][v] && (out_top_q[p%NUM_DIRS].hops == HOPS_W'(1) ||
                                                     out_top_stops_next_q[p%NUM_DIRS]);
        output_outstanding_d[p][v] = output_outstanding_q[p][v] + count_t'(output_spend[p][v]) -
            count_t'(link_rtr_credit[p][v]);
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      input_occupancy_q    <= '0;
      output_outstanding_q <= '0;
    end else begin
      input_occupancy_q    <= input_occupancy_d;
      output_outstanding_q <= output_outstanding_d;
    end
  end

  // Packet framing per output VC
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_open_d;

  always_comb begin
    output_open_d = output_open_q;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (output_send[p][v]) output_open_d[p][v] = !rtr_link_flit[p].flit.tail;
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) output_open_q <= '0;
    else output_open_q <= output_open_d;
  end

  // Slots freed and flits sent from the buffers per VC in one cycle
  logic [NUM_VCS-1:0][PORT_W-1:0] freed_count;
  logic [NUM_VCS-1:0][PORT_W-1:0] sent_count;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      freed_count[v] = '0;
      sent_count[v]  = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        freed_count[v] = freed_count[v] + PORT_W'(input_free[p][v]);
        sent_count[v] = sent_count[v] +
            PORT_W'(output_send[p][v] && !(p < NUM_DIRS && pass_out[p%NUM_DIRS]));
      end
    end
  end

  // Watched packet tracker
  logic [NUM_PORTS-1:0] watch_arrive;
  logic [NUM_PORTS-1:0] watch_send;
  vc_t [NUM_PORTS-1:0] arrive_vc;
  node_t [NUM_PORTS-1:0] arrive_dst;
  vc_t [NUM_PORTS-1:0] send_vc;
  logic [NUM_PORTS-1:0] send_head;
  index_t [NUM_PORTS-1:0] send_index;
  logic [PORT_W-1:0] watch_arrive_port;
  vc_t watch_arrive_vc;
  logic watch_pass;
  port_e watch_route_now;
  logic watch_send_vc;
  logic watch_send_head;
  index_t watch_send_index;
  logic watch_seen_q;
  port_e watch_input_q;
  vc_t watch_vc_q;
  port_e watch_route_q;
  count_t watch_count_q;
  count_t watch_ahead_q;
  index_t watch_next_q;
  logic watch_pulse;
  logic watch_leave;
  port_e watch_route_d;

  always_comb begin
    watch_arrive_port = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      watch_arrive[p] = link_rtr_flit[p].valid && flit_watched(link_rtr_flit[p].flit.payload);
      watch_send[p] = rtr_link_flit[p].valid && flit_watched(rtr_link_flit[p].flit.payload);
      arrive_vc[p] = link_rtr_flit[p].flit.vc;
      arrive_dst[p] = link_rtr_flit[p].flit.payload[NODE_W-1:0];
      send_vc[p] = rtr_link_flit[p].flit.vc;
      send_head[p] = rtr_link_flit[p].flit.head;
      send_index[p] = flit_index(rtr_link_flit[p].flit.payload);
      if (watch_arrive[p]) watch_arrive_port = PORT_W'(p);
    end

    // Index narrow per-port fields only, so unobserved payload bits stay unloaded
    watch_arrive_vc = arrive_vc[watch_arrive_port];
    watch_pass = (|watch_arrive) && pass_in[watch_arrive_port];
    watch_route_d = xy_route(router_x, router_y, COLUMN[arrive_dst[watch_arrive_port]],
                             ROW[arrive_dst[watch_arrive_port]]);
    watch_route_now = watch_seen_q ? watch_route_q : watch_route_d;
    watch_send_vc = send_vc[watch_route_now] == (watch_seen_q ? watch_vc_q : watch_arrive_vc);
    watch_send_head = send_head[watch_route_now];
    watch_send_index = send_index[watch_route_now];
    watch_pulse = input_free[watch_input_q][watch_vc_q];
    watch_leave = (watch_count_q != '0) && watch_pulse && (watch_ahead_q == '0);
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      watch_seen_q  <= 1'b0;
      watch_input_q <= PORT_LOCAL;
      watch_vc_q    <= '0;
      watch_route_q <= PORT_LOCAL;
      watch_count_q <= '0;
      watch_ahead_q <= '0;
      watch_next_q  <= '0;
    end else begin
      // Latch the path at the first watched arrival
      if (|watch_arrive && !watch_seen_q) begin
        watch_seen_q  <= 1'b1;
        watch_input_q <= port_e'(watch_arrive_port);
        watch_vc_q    <= watch_arrive_vc;
        watch_route_q <= watch_route_d;
      end

      // Count the flits still ahead of the first watched flit in the buffer
      if (|watch_arrive && !watch_pass && (watch_count_q == '0) && !watch_leave) begin
        watch_ahead_q <= input_occupancy_q[watch_arrive_port][watch_arrive_vc] -
            count_t'(input_free[watch_arrive_port][watch_arrive_vc]);
      end else if ((watch_count_q != '0) && watch_pulse && (watch_ahead_q != '0)) begin
        watch_ahead_q <= watch_ahead_q - count_t'(1);
      end

      watch_count_q <= watch_count_q + count_t'(|watch_arrive && !watch_pass) -
          count_t'(watch_leave);
      if (watch_leave || watch_pass) watch_next_q <= watch_next_q + index_t'(1);
    end
  end

  // Head-of-line window of the first watched flit in the buffer
  logic   front_present;
  logic   front_is_head;
  logic   front_credit;
  logic   front_vc_free;
  logic   front_eligible;
  logic   front_eligible_q;
  logic   front_head_q;
  logic   front_lost;
  logic   front_claim_lost;
  logic   front_aged;
  wait_t  front_losses_q;
  wait_t  front_losses_d;
  wait_t  front_total_q;
  wait_t  front_total_d;
  claim_t front_claims_q;
  claim_t front_claims_d;
  wait_t  front_threshold;
  wait_t  front_limit;
  logic   other_head_sent;

  always_comb begin
    if (watch_leave) begin
      front_present = watch_count_q >= count_t'(2);
      front_is_head = 1'b0;
    end else begin
      front_present = (watch_count_q != '0) && (watch_ahead_q == count_t'(watch_pulse));
      front_is_head = watch_next_q == '0;
    end
    front_credit = output_outstanding_d[watch_route_q][watch_vc_q] <
        output_advertised(int'(watch_route_q));
    front_vc_free = !front_is_head || !output_open_d[watch_route_q][watch_vc_q];
    front_eligible = front_present && front_credit && front_vc_free;
    front_threshold = wait_t'(regs_rtr_cfg.aging_threshold[class_of_vc(watch_vc_q)]);
    front_limit = front_threshold + wait_t'(HOL_ROTATION_LOSSES);

    // A grant in the previous cycle shows as the watched flit leaving now
    front_lost = front_eligible_q && !watch_leave;
    if (front_lost) front_losses_d = front_losses_q + wait_t'(1);
    else front_losses_d = '0;

    // Claims of the output VC lost by the waiting head after it aged. Another head
    // leaves on the VC and holds it, or took its last credit.
    other_head_sent = rtr_link_flit[watch_route_q].valid &&
        !flit_watched(rtr_link_flit[watch_route_q].flit.payload) &&
        (rtr_link_flit[watch_route_q].flit.vc == watch_vc_q) &&
        rtr_link_flit[watch_route_q].flit.head;
    front_aged = front_total_q > front_threshold;
    front_claim_lost = front_lost && front_head_q && front_aged && other_head_sent &&
        !front_eligible;
    if (watch_leave) begin
      front_total_d  = '0;
      front_claims_d = '0;
    end else begin
      front_total_d  = front_total_q + wait_t'(front_lost);
      front_claims_d = front_claims_q + claim_t'(front_claim_lost);
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      front_eligible_q <= 1'b0;
      front_head_q     <= 1'b0;
      front_losses_q   <= '0;
      front_total_q    <= '0;
      front_claims_q   <= '0;
    end else begin
      front_eligible_q <= front_eligible;
      front_head_q     <= front_is_head;
      front_losses_q   <= front_losses_d;
      front_total_q    <= front_total_d;
      front_claims_q   <= front_claims_d;
    end
  end

  // Terms of every group
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_for_buffered_flit;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_within_depth;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_within_credits;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_contiguous;
  logic [NUM_PORTS-1:0] no_flit_to_edge;
  logic [NUM_VCS-1:0] flit_conservation;
  logic watch_single_arrival;
  logic watch_single_path;
  logic watch_leaves_in_turn;
  logic watch_leaves_on_route;
  logic [NUM_DIRS-1:0] link_expected;
  logic [NUM_DIRS-1:0] link_sent_as_ranked;
  logic [NUM_DIRS-1:0] bypass_carries_input;
  logic [NUM_DIRS-1:0] request_in_range;
  logic head_of_line_bound;
  logic claim_bound;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        credit_for_buffered_flit[p][v] = (count_t'(rtr_link_credit[p][v]) +
                                          count_t'(input_refill[p][v])) <= input_occupancy_q[p][v];
        input_within_depth[p][v] = input_occupancy_d[p][v] <= count_t'(VC_DEPTH);
        output_within_credits[p][v] = output_outstanding_d[p][v] <= output_advertised(p);
        output_contiguous[p][v] = !output_send[p][v] ||
            (rtr_link_flit[p].flit.head == !output_open_q[p][v]);
      end
      no_flit_to_edge[p] = port_exists(MESH_X, MESH_Y, router_x, router_y, p) ||
          !rtr_link_flit[p].valid;
    end
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      flit_conservation[v] = freed_count[v] == sent_count[v];
    end

    watch_single_arrival = (watch_arrive & (watch_arrive - 1'b1)) == '0;
    watch_single_path = !(|watch_arrive) || !watch_seen_q ||
        ((watch_arrive_port == watch_input_q) && (watch_arrive_vc == watch_vc_q));
    watch_leaves_in_turn = (|watch_send) == (watch_leave || watch_pass);
    watch_leaves_on_route = !(watch_leave || watch_pass) ||
        ((watch_send == (NUM_PORTS'(1) << watch_route_now)) && watch_send_vc &&
         (watch_send_index == watch_next_q) && (watch_send_head == (watch_next_q == '0)) &&
         (!watch_pass || ((watch_count_q == '0) &&
                          (int'(watch_route_now) == int'(opposite(watch_arrive_port))))));

    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      link_expected[dir] = !BYPASS || !link_rtr_flit[dir].valid ||
          (in_top_q[dir].valid && flit_matches(link_rtr_flit[dir].flit, in_top_q[dir]));
      link_sent_as_ranked[dir] = !BYPASS || !rtr_link_flit[dir].valid ||
          (out_top_q[dir].valid && flit_matches(rtr_link_flit[dir].flit, out_top_q[dir]));
      bypass_carries_input[dir] = !pass_out[dir] ||
          (link_rtr_flit[opposite(dir)].valid &&
           (link_rtr_flit[opposite(dir)].flit == rtr_link_flit[dir].flit));
      request_in_range[dir] = !rtr_link_ssr[dir].valid ||
          ((rtr_link_ssr[dir].hops != '0) && (int'(rtr_link_ssr[dir].hops) <= int'(HOP_LIMIT)) &&
           (int'(rtr_link_ssr[dir].hops) <= int'(mesh_reach(MESH_X, MESH_Y, router_x, router_y, dir))));
    end

    head_of_line_bound = front_losses_d <= front_limit;
    claim_bound = front_claims_d <= claim_t'(HOL_CLAIMS);
  end

  // Induction invariants on the router state behind the ports
  localparam int unsigned TAIL_SLOTS = VC_DEPTH - 1;

  function automatic logic route_valid(logic [NUM_PORTS-1:0] route);
    logic [NUM_PORTS-1:0] existing;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      existing[port] = port_exists(MESH_X, MESH_Y, router_x, router_y, port);
    end
    return ((route & (route - 1'b1)) == '0) && ((route & ~existing) == '0);
  endfunction

  // A planned stop on a mesh route lies within the hop limit and inside the mesh
  function automatic logic hops_fit(logic [NUM_PORTS-1:0] route, logic [HOPS_W-1:0] hops);
    logic fit;
    fit = 1'b1;
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      if (BYPASS && route[dir]) begin
        fit = fit && (hops != '0) && (int'(hops) <= int'(HOP_LIMIT)) &&
            (int'(hops) <= int'(mesh_reach(MESH_X, MESH_Y, router_x, router_y, dir)));
      end
    end
    return fit;
  endfunction

  // A plan names a destination in the mesh and the route and stop from here toward it.
  // The buffer group also lets a body flit without an open packet carry an empty plan,
  // because only the delivery group ties packets at a node to its router.
  function automatic logic plan_fits(rtr_plan_t plan);
    rtr_plan_t expected;
    expected = xy_plan(router_x, router_y, plan.dst_x, plan.dst_y, plan.urgency, HOP_LIMIT);
    return !BYPASS || ((int'(plan.dst_x) < int'(MESH_X)) && (int'(plan.dst_y) < int'(MESH_Y)) &&
                       (plan.route == expected.route) && (plan.hops == expected.hops));
  endfunction

  // Route and planned stop of a packet here, as the input unit computes them from its
  // destination
  function automatic logic [NUM_PORTS-1:0] plan_route(node_t dst);
    logic [NUM_PORTS-1:0] route;
    route = '0;
    if (int'(dst) >= int'(MESH_X * MESH_Y)) route[PORT_LOCAL] = 1'b1;
    else route[xy_route(router_x, router_y, COLUMN[dst], ROW[dst])] = 1'b1;
    return route;
  endfunction

  function automatic hops_t plan_hops(node_t dst);
    int distance;
    distance = 0;
    if (int'(dst) < int'(MESH_X * MESH_Y)) begin
      case (xy_route(router_x, router_y, COLUMN[dst], ROW[dst]))
        PORT_EAST:  distance = int'(COLUMN[dst]) - int'(router_x);
        PORT_WEST:  distance = int'(router_x) - int'(COLUMN[dst]);
        PORT_NORTH: distance = int'(ROW[dst]) - int'(router_y);
        PORT_SOUTH: distance = int'(router_y) - int'(ROW[dst]);
        default:    distance = 0;
      endcase
    end
    return (distance > int'(HOP_LIMIT)) ? hops_t'(HOP_LIMIT) : hops_t'(distance);
  endfunction

  // A stored plan names the destination of its packet and the route and stop from here
  function automatic logic plan_matches(rtr_plan_t plan, node_t dst);
    return (int'(dst) < int'(MESH_X * MESH_Y)) && (plan.route == plan_route(dst)) &&
        (plan.hops == plan_hops(dst)) && (plan.dst_x == COLUMN[dst]) && (plan.dst_y == ROW[dst]);
  endfunction

  // Router state behind the ports. Every invariant reads the router through these
  // names and the per-VC buffer taps below, so a renamed register changes only here.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_grant_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] tap_select_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] tap_credit_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_output_held_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] tap_token_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] tap_reserve_used_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] tap_output_straight_q;
  port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_output_owner_q;
  rtr_cand_t [NUM_PORTS-1:0] tap_cand_q;
  rtr_plan_t [NUM_DIRS-1:0] tap_expect_plan_q;
  logic [NUM_DIRS-1:0] tap_pass_token_q;
  logic [NUM_DIRS-1:0] tap_pass_claim_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_head_valid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_head_flit_head;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_head_flit_tail;
  rtr_plan_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_head_plan;
  rtr_pos_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_pop_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_held_open;

  assign tap_grant_q = u_credit.alloc_input_grant_q;
  assign tap_select_q = u_xbar.alloc_xbar_select_q;
  assign tap_credit_count_q = u_credit.credit_count_q;
  assign tap_output_held_q = u_setup.output_held_q;
  assign tap_output_straight_q = u_setup.alloc_output_straight_q;
  assign tap_output_owner_q = u_setup.output_owner_q;
  assign tap_cand_q = u_setup.alloc_setup_cand;
  assign tap_token_q = u_credit.token_q;
  assign tap_reserve_used_q = u_credit.reserve_used_q;

  if (BYPASS) begin : g_bypass_taps
    assign tap_pass_token_q = gen_bypass.u_bypass.pass_token_q;
    assign tap_pass_claim_q = gen_bypass.u_bypass.pass_claim_q;
    assign tap_expect_plan_q = gen_bypass.u_bypass.expect_plan_q;
  end else begin : g_no_bypass_taps
    assign tap_pass_token_q = '0;
    assign tap_pass_claim_q = '0;
    assign tap_expect_plan_q = '0;
  end

  // Spends registered for the traversal cycle, from the ranked request of each output
  logic [NUM_DIRS-1:0] spend_valid;
  logic [NUM_DIRS-1:0] spend_token;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] credit_spend_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_spend_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] landing_used;

  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      spend_valid[dir] = BYPASS && out_top_q[dir].valid &&
          (!out_top_passing_q[dir] || router_pass_q[opposite(dir)]);
      spend_token[dir] = out_top_passing_q[dir] ? !out_top_stops_next_q[dir] :
          (out_top_q[dir].hops != HOPS_W'(1));
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        credit_spend_q[dir][v] = spend_valid[dir] && !spend_token[dir] &&
            (out_top_q[dir].vc == vc_t'(v));
        token_spend_q[dir][v] = spend_valid[dir] && spend_token[dir] &&
            (out_top_q[dir].vc == vc_t'(v));

        // The landing slot is taken by a cut-short flit, or its token is on the way back
        landing_used[dir][v] = BYPASS && (tap_reserve_used_q[dir][v] || input_refill[dir][v]);
      end
    end
  end

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] buffer_matches_count;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] buffer_vc_consistent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] buffer_routes_valid;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] grant_has_flit;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_balance;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] packets_well_formed;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] leave_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] leave_open;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] leave_route_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] leave_route;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] leave_open_next;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] leave_route_next;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_release;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] cand_matches;
  logic [NUM_PORTS-1:0] cand_valid;
  node_t [NUM_PORTS-1:0][NUM_VCS-1:0] leave_dst_q;
  node_t [NUM_PORTS-1:0][NUM_VCS-1:0] leave_dst;
  node_t [NUM_PORTS-1:0][NUM_VCS-1:0] leave_dst_next;

  // Destination of the packet open on every input and output VC, from its head
  node_t [NUM_PORTS-1:0][NUM_VCS-1:0] in_dst_q;
  node_t [NUM_PORTS-1:0][NUM_VCS-1:0] out_dst_q;
  node_t [NUM_PORTS-1:0][NUM_VCS-1:0] out_dst_d;

  always_comb begin
    out_dst_d = out_dst_q;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (output_send[p][v] && rtr_link_flit[p].flit.head) begin
          out_dst_d[p][v] = rtr_link_flit[p].flit.payload[NODE_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      in_dst_q  <= '0;
      out_dst_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (input_arrive[p][v] && link_rtr_flit[p].flit.head) begin
            in_dst_q[p][v] <= link_rtr_flit[p].flit.payload[NODE_W-1:0];
          end
        end
      end
      out_dst_q <= out_dst_d;
    end
  end
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_owned;
  logic [NUM_PORTS-1:0] grant_single;
  logic [NUM_PORTS-1:0] select_single;
  logic [NUM_PORTS-1:0] select_matches_grant;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_state_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_state_vc
      logic head_valid;
      logic [1:0] slot_count;
      logic [1:0] read_ptr;
      logic [1:0] write_ptr;
      logic [TAIL_SLOTS-1:0] slot_used;
      logic [TAIL_SLOTS-1:0] slot_vc_ok;
      logic [TAIL_SLOTS-1:0] slot_route_ok;
      logic [NUM_PORTS-1:0] head_route;
      logic [NUM_PORTS-1:0] held_route;
      logic [TAIL_SLOTS-1:0] slot_head;
      logic [TAIL_SLOTS-1:0] slot_tail;
      logic [TAIL_SLOTS-1:0][NUM_PORTS-1:0] slot_route;
      logic [TAIL_SLOTS-1:0][HOPS_W-1:0] slot_hops;
      rtr_plan_t [TAIL_SLOTS-1:0] slot_plan;
      node_t [TAIL_SLOTS-1:0] slot_dst;
      node_t head_dst;
      rtr_plan_t head_plan;
      rtr_plan_t held_plan;
      logic [HOPS_W-1:0] head_hops;
      logic [HOPS_W-1:0] held_hops;
      logic inflight;
      logic spend_credit;

      assign head_valid = gen_input[p].u_input.gen_vc[v].head_valid_q;
      assign slot_count = 2'(gen_input[p].u_input.gen_vc[v].slot_count_q);
      assign read_ptr = 2'(gen_input[p].u_input.gen_vc[v].read_ptr_q);
      assign write_ptr = 2'(gen_input[p].u_input.gen_vc[v].write_ptr_q);

      // Mark the slots between the read and write pointers
      for (genvar slot = 0; slot < TAIL_SLOTS; slot++) begin : g_slot
        logic [1:0] offset;
        assign offset = (slot >= read_ptr) ? 2'(slot - read_ptr) : 2'(slot + TAIL_SLOTS - read_ptr);
        assign slot_used[slot] = offset < slot_count;
        assign slot_vc_ok[slot] = !slot_used[slot] ||
            (gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.vc == vc_t'(v));
        assign slot_head[slot] = gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.head;
        assign slot_tail[slot] = gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.tail;
        assign slot_plan[slot] = gen_input[p].u_input.gen_vc[v].slot_q[slot].plan;
        assign slot_route[slot] = slot_plan[slot].route;
        assign slot_hops[slot] = slot_plan[slot].hops;
        assign slot_dst[slot] = gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.payload[NODE_W-1:0];
        assign slot_route_ok[slot] = !slot_used[slot] ||
            (route_valid(slot_route[slot]) && hops_fit(slot_route[slot], slot_hops[slot]) &&
             ((slot_plan[slot] == '0) || plan_fits(slot_plan[slot])));
      end

      // Every buffered flit and open packet routes to at most one existing port
      assign head_plan = gen_input[p].u_input.gen_vc[v].head_q.plan;
      assign held_plan = gen_input[p].u_input.gen_vc[v].held_plan_q;
      assign head_route = head_plan.route;
      assign held_route = held_plan.route;
      assign head_hops = head_plan.hops;
      assign head_dst = gen_input[p].u_input.gen_vc[v].head_q.flit.payload[NODE_W-1:0];
      assign held_hops = held_plan.hops;
      assign tap_head_plan[p][v] = head_plan;
      assign tap_pop_count_q[p][v] = gen_input[p].u_input.gen_vc[v].pop_count_q;
      assign tap_held_open[p][v] = held_route != '0;
      assign tap_head_valid[p][v] = head_valid;
      assign tap_head_flit_head[p][v] = gen_input[p].u_input.gen_vc[v].head_q.flit.head;
      assign tap_head_flit_tail[p][v] = gen_input[p].u_input.gen_vc[v].head_q.flit.tail;
      assign buffer_routes_valid[p][v] = (&slot_route_ok) &&
          (!head_valid || (route_valid(head_route) && hops_fit(head_route, head_hops) &&
                           ((head_plan == '0) || plan_fits(head_plan)))) &&
          route_valid(held_route) && hops_fit(held_route, held_hops) &&
          ((held_plan == '0) || plan_fits(held_plan));

      assign buffer_matches_count[p][v] = (slot_count <= 2'(TAIL_SLOTS)) &&
          (read_ptr < 2'(TAIL_SLOTS)) &&
          (write_ptr == ((32'(read_ptr) + 32'(slot_count) >= TAIL_SLOTS) ?
                         2'(read_ptr + slot_count - TAIL_SLOTS) : 2'(read_ptr + slot_count))) &&
          (head_valid || (slot_count == '0)) &&
          (port_exists(MESH_X, MESH_Y, router_x, router_y, p) || !head_valid) &&
          (input_occupancy_q[p][v] == count_t'(head_valid) + count_t'(slot_count));
      assign buffer_vc_consistent[p][v] = (&slot_vc_ok) && (!head_valid ||
          (gen_input[p].u_input.gen_vc[v].head_q.flit.vc == vc_t'(v)));
      assign grant_has_flit[p][v] = !tap_grant_q[p][v] || head_valid;

      // Walk the packet chain from the last flit that left, through the buffer, to the
      // open packet of the arrival side: heads follow tails, and a packet keeps its route.
      // With bypass every route and planned stop also follows from the packet's
      // destination, so a body flit plans the stop that its head would.
      always_comb begin
        logic pop;
        logic open;
        logic [NUM_PORTS-1:0] route;
        node_t dst;
        node_t head_packet_dst;
        logic ok;
        pop = tap_grant_q[p][v];
        head_packet_dst = tap_head_flit_head[p][v] ? head_dst : leave_dst_q[p][v];
        leave_open[p][v] = pop ? !tap_head_flit_tail[p][v] : leave_open_q[p][v];
        leave_route[p][v] = pop ? head_route : leave_route_q[p][v];
        leave_dst[p][v] = pop ? head_packet_dst : leave_dst_q[p][v];
        open = leave_open[p][v];
        route = leave_route[p][v];
        dst = leave_dst[p][v];
        ok = !open || (route != '0);
        if (BYPASS && open) ok = ok && (route == plan_route(dst));

        // Check the head register also in the cycle its flit leaves
        if (BYPASS && head_valid) ok = ok && plan_matches(head_plan, head_packet_dst);
        if (head_valid && !pop) begin
          ok = ok && (tap_head_flit_head[p][v] == !open) && (!open || (head_route == route));
          dst = head_packet_dst;
          open = !tap_head_flit_tail[p][v];
          route = head_route;
        end
        for (int unsigned step = 0; step < TAIL_SLOTS; step++) begin
          int unsigned slot;
          slot = (32'(read_ptr) + step) % TAIL_SLOTS;
          if (step < 32'(slot_count)) begin
            ok = ok && (slot_head[slot] == !open) && (!open || (slot_route[slot] == route));
            if (slot_head[slot]) dst = slot_dst[slot];
            if (BYPASS) ok = ok && plan_matches(slot_plan[slot], dst);
            open = !slot_tail[slot];
            route = slot_route[slot];
          end
        end
        packets_well_formed[p][v] = ok && ((held_route != '0) == open) &&
            (!open || (held_route == route));
        if (BYPASS) begin
          packets_well_formed[p][v] = packets_well_formed[p][v] &&
              (open ? ((in_dst_q[p][v] == dst) && plan_matches(held_plan, dst)) :
                      (held_plan == '0));
        end
      end

      // Every candidate of this VC describes the flit at its position where that flit is
      // buffered. A candidate for a landing flit that never arrived names no buffered flit.
      always_comb begin
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          logic ok;
          ok = 1'b1;
          if (tap_cand_q[out].valid && tap_cand_q[out].port[p] &&
              (tap_cand_q[out].vc == vc_t'(v))) begin
            if (head_valid && (tap_pop_count_q[p][v] == tap_cand_q[out].pos)) begin
              ok = ok && (tap_head_flit_head[p][v] == tap_cand_q[out].head) &&
                  (tap_head_flit_tail[p][v] == tap_cand_q[out].tail) &&
                  (head_plan == tap_cand_q[out].plan);
            end
            for (int unsigned step = 0; step < TAIL_SLOTS; step++) begin
              int unsigned slot;
              slot = (32'(read_ptr) + step) % TAIL_SLOTS;
              if ((step < 32'(slot_count)) &&
                  (tap_pop_count_q[p][v] + rtr_pos_t'(step + 1) == tap_cand_q[out].pos)) begin
                ok = ok && (slot_head[slot] == tap_cand_q[out].head) &&
                    (slot_tail[slot] == tap_cand_q[out].tail) &&
                    (slot_plan[slot] == tap_cand_q[out].plan);
              end
            end
          end
          cand_matches[p][v][out] = !BYPASS || ok;
        end
      end

      // A flit that passes leaves this input too, after the chain above. Its VC buffer
      // is empty, so the chain still ends at the held route from before the pass.
      always_comb begin
        logic pass_arrive;
        pass_arrive = (p < NUM_DIRS) && router_pass_q[p%NUM_DIRS] &&
            (router_pass_vc_q[p%NUM_DIRS] == vc_t'(v)) && link_rtr_flit[p].valid;
        leave_open_next[p][v] = pass_arrive ? !link_rtr_flit[p].flit.tail : leave_open[p][v];
        leave_route_next[p][v] = pass_arrive ? (NUM_PORTS'(1) << opposite(p)) : leave_route[p][v];
        leave_dst_next[p][v] = (pass_arrive && link_rtr_flit[p].flit.head) ?
            link_rtr_flit[p].flit.payload[NODE_W-1:0] : leave_dst[p][v];
      end

      // Credits held, in flight and outstanding add up to the advertised count
      always_comb begin
        inflight = 1'b0;
        for (int unsigned source = 0; source < NUM_PORTS; source++) begin
          inflight = inflight || (tap_select_q[p][source] && tap_grant_q[source][v]);
        end
      end

      // A mesh output with landing slots spends its credit on the registered decision
      if (BYPASS && p < NUM_DIRS) begin : g_spend
        assign spend_credit = credit_spend_q[p%NUM_DIRS][v];
      end else begin : g_grant
        assign spend_credit = inflight;
      end

      assign credit_balance[p][v] = (input_occupancy_q[p][v] <= count_t'(VC_DEPTH)) &&
          (output_outstanding_q[p][v] <= output_advertised(p)) &&
          (count_t'(tap_credit_count_q[p][v]) <= output_advertised(p)) &&
          (count_t'(tap_credit_count_q[p][v]) + output_outstanding_q[p][v] +
           count_t'(spend_credit) == output_advertised(p));
    end

    always_comb begin
      logic [NUM_PORTS-1:0] selected_by;
      logic [NUM_PORTS-1:0] select_row;
      logic [NUM_VCS-1:0] grant_row;
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        selected_by[out] = tap_select_q[out][p];
        select_row[out] = tap_select_q[p][out];
        grant_row[out % NUM_VCS] = tap_grant_q[p][out % NUM_VCS];
      end
      grant_single[p] = (grant_row & (grant_row - 1'b1)) == '0;
      select_single[p] = ((select_row & (select_row - 1'b1)) == '0) &&
          ((selected_by & (selected_by - 1'b1)) == '0);
      select_matches_grant[p] = (grant_row != '0) == (selected_by != '0);
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      leave_open_q  <= '0;
      leave_route_q <= '0;
      leave_dst_q   <= '0;
    end else begin
      leave_open_q  <= leave_open_next;
      leave_route_q <= leave_route_next;
      leave_dst_q   <= leave_dst_next;
    end
  end

  // An output VC is held exactly while one input has a packet open toward it. A bypass
  // claim that goes unused and a passing tail release it only at the end of traversal.
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        logic [NUM_PORTS-1:0] owners;
        logic held;
        logic release_now;
        release_now = 1'b0;
        if (BYPASS && out < NUM_DIRS) begin
          if (router_pass_q[opposite(out)] && (router_pass_vc_q[opposite(out)] == vc_t'(v))) begin
            release_now = link_rtr_flit[opposite(out)].valid ?
                (router_expect_tail_q[opposite(out)] && !router_expect_head_q[opposite(out)]) :
                tap_pass_claim_q[opposite(out)];
          end
        end
        output_release[out][v] = release_now;
        for (int unsigned source = 0; source < NUM_PORTS; source++) begin
          owners[source] = leave_open_next[source][v] && leave_route_next[source][v][out];
        end
        held = tap_output_held_q[out][v] && !release_now;
        output_owned[out][v] = (held == (owners != '0)) &&
            ((owners & (owners - 1'b1)) == '0) && (held == output_open_d[out][v]) &&
            (!release_now || tap_output_held_q[out][v]);

        // The owner's packet is the one open on the output VC
        if (BYPASS) begin
          for (int unsigned source = 0; source < NUM_PORTS; source++) begin
            if (owners[source]) begin
              output_owned[out][v] = output_owned[out][v] &&
                  (leave_dst_next[source][v] == out_dst_d[out][v]);
            end
          end
        end

        // The registered owner of a held output VC is the input with the open packet
        if (BYPASS) begin
          output_owned[out][v] = output_owned[out][v] &&
              (!held || (tap_output_owner_q[out][v] == owners));
        end
      end
    end
  end

  // Registered decisions agree with the ranked requests, and returns with the grants
  logic [NUM_DIRS-1:0] decision_matches;
  logic [NUM_DIRS-1:0] local_grant_matches;
  logic [NUM_DIRS-1:0] requests_ranked;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] returns_match;

  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      int unsigned out;
      logic ok;
      out = opposite(dir);

      // Input side: expectation, cut and pass of the top request of the incoming link
      ok = (router_expect_valid_q[dir] == in_top_q[dir].valid) &&
          (port_exists(MESH_X, MESH_Y, router_x, router_y, dir) || !in_top_q[dir].valid) &&
          (router_expect_cut_q[dir] ==
           (in_top_q[dir].valid && !in_top_stops_q[dir] && !router_pass_q[dir]));
      if (in_top_q[dir].valid) begin
        ok = ok && (router_pass_vc_q[dir] == in_top_q[dir].vc) &&
            (router_expect_head_q[dir] == in_top_q[dir].head) &&
            (router_expect_tail_q[dir] == in_top_q[dir].tail);
      end
      if (router_pass_q[dir]) begin
        ok = ok && in_top_q[dir].valid && !in_top_stops_q[dir] && out_top_q[out].valid &&
            out_top_passing_q[out] && (out_top_q[out] == in_top_q[dir]) &&
            (tap_pass_token_q[dir] == !out_top_stops_next_q[out]) &&
            (tap_pass_claim_q[dir] == (in_top_q[dir].head && !in_top_q[dir].tail)) &&
            !tap_head_valid[dir][router_pass_vc_q[dir]] &&
            rtr_link_token[dir][router_pass_vc_q[dir]] &&
            !rtr_link_credit[dir][router_pass_vc_q[dir]];
      end
      decision_matches[dir] = !BYPASS || (ok && (router_pass_q[dir] || !tap_pass_claim_q[dir]));

      // Registered top requests plan a stop past this router inside the mesh
      ok = !out_top_q[out].valid ||
          ((int'(out_top_distance_q[out]) < int'(HOP_LIMIT)) &&
           (out_top_q[out].hops > out_top_distance_q[out]) &&
           (int'(out_top_q[out].hops) <= int'(HOP_LIMIT)) &&
           (int'(out_top_q[out].hops - out_top_distance_q[out]) <=
            int'(mesh_reach(MESH_X, MESH_Y, router_x, router_y, out))));
      ok = ok && (!in_top_q[dir].valid ||
          ((in_top_distance_q[dir] != '0) && (int'(in_top_distance_q[dir]) <= int'(HOP_LIMIT)) &&
           (in_top_q[dir].hops >= in_top_distance_q[dir]) &&
           (int'(in_top_q[dir].hops) <= int'(HOP_LIMIT)) &&
           (int'(in_top_q[dir].hops - in_top_distance_q[dir]) <=
            int'(mesh_reach(MESH_X, MESH_Y, router_x, router_y, out)))));
      // Every registered top request names a destination in the mesh, even one that its
      // own router did not grant
      ok = ok && (!out_top_q[out].valid || ((int'(out_top_q[out].dst_x) < int'(MESH_X)) &&
                                            (int'(out_top_q[out].dst_y) < int'(MESH_Y))));
      ok = ok && (!in_top_q[dir].valid || ((int'(in_top_q[dir].dst_x) < int'(MESH_X)) &&
                                           (int'(in_top_q[dir].dst_y) < int'(MESH_Y))));
      requests_ranked[dir] = !BYPASS || ok;

      // The registered landing plan follows from the expected request's destination
      if (BYPASS && router_expect_valid_q[dir]) begin
        requests_ranked[dir] = requests_ranked[dir] &&
            (tap_expect_plan_q[dir] == xy_plan(router_x, router_y, in_top_q[dir].dst_x,
                                               in_top_q[dir].dst_y, in_top_q[dir].urgency,
                                               HOP_LIMIT));
      end

      // Output side: a local grant exactly where the local request ranked first
      ok = ((tap_select_q[dir] != '0) == (out_top_q[dir].valid && !out_top_passing_q[dir])) &&
          (port_exists(MESH_X, MESH_Y, router_x, router_y, dir) || !out_top_q[dir].valid);
      for (int unsigned source = 0; source < NUM_PORTS; source++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (tap_select_q[dir][source] && tap_grant_q[source][v]) begin
            ok = ok && (out_top_q[dir].vc == vc_t'(v)) &&
                ((out_top_q[dir].hops == hops_t'(1)) ||
                 (out_top_q[dir].hops == tap_head_plan[source][v].hops)) &&
                (out_top_q[dir].dst_x == tap_head_plan[source][v].dst_x) &&
                (out_top_q[dir].dst_y == tap_head_plan[source][v].dst_y) &&
                (out_top_q[dir].head == tap_head_flit_head[source][v]) &&
                (out_top_q[dir].tail == tap_head_flit_tail[source][v]);
          end
        end
      end
      local_grant_matches[dir] = !BYPASS || ok;

      // Every freed slot returns exactly one credit or token, and a taken landing
      // slot keeps its flit until a grant frees a slot
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        returns_match[dir][v] = !BYPASS ||
            ((tap_grant_q[dir][v] == (rtr_link_credit[dir][v] || input_refill[dir][v])) &&
             !(rtr_link_credit[dir][v] && rtr_link_token[dir][v]) &&
             (!tap_reserve_used_q[dir][v] ||
              (tap_head_valid[dir][v] && !tap_grant_q[dir][v] && !rtr_link_token[dir][v])));
      end
    end
  end

  // Candidates name one existing input each, on a path XY routing can take, and no two
  // outputs name the same input
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      logic ok;
      ok = 1'b1;
      if (tap_cand_q[out].valid) begin
        ok = ((tap_cand_q[out].port & (tap_cand_q[out].port - 1'b1)) == '0) &&
            (tap_cand_q[out].port != '0) &&
            (tap_cand_q[out].plan.route == (NUM_PORTS'(1) << out)) &&
            port_exists(MESH_X, MESH_Y, router_x, router_y, out) &&
            hops_fit(tap_cand_q[out].plan.route, tap_cand_q[out].plan.hops) &&
            plan_fits(tap_cand_q[out].plan);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (tap_cand_q[out].port[port]) begin
            ok = ok && xy_path(out, port) && port_exists(MESH_X, MESH_Y, router_x, router_y, port);
          end
        end
        for (int unsigned other = 0; other < NUM_PORTS; other++) begin
          if (other != out && tap_cand_q[other].valid) begin
            ok = ok && ((tap_cand_q[out].port & tap_cand_q[other].port) == '0);
          end
        end
      end
      cand_valid[out] = !BYPASS || ok;
    end
  end

  logic state_ok;
  logic packet_state_ok;

  // Check every crossbar select joins existing ports on an XY path
  logic [NUM_PORTS-1:0] select_on_path;

  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      select_on_path[out] = 1'b1;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (tap_select_q[out][port]) begin
          select_on_path[out] = select_on_path[out] && xy_path(out, port) &&
              port_exists(MESH_X, MESH_Y, router_x, router_y, port) &&
              port_exists(MESH_X, MESH_Y, router_x, router_y, out);
        end
      end
    end
  end

  assign state_ok = &{select_on_path, buffer_matches_count, buffer_vc_consistent,
                      buffer_routes_valid, grant_has_flit, credit_balance, grant_single, select_single,
                      select_matches_grant, decision_matches, local_grant_matches,
                      requests_ranked, returns_match, cand_matches, cand_valid};
  assign packet_state_ok = &{packets_well_formed, output_owned};

  // Stored injection times
  // The nodes inject every head with a zero time. Asserting that every stored time is zero
  // keeps the time tier of allocation from ranking free values in the induction step.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] times_zero;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_time_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_time_vc
      logic [1:0] read_ptr;
      logic [1:0] slot_count;
      logic [TAIL_SLOTS-1:0] slot_ok;
      logic head_ok;

      assign read_ptr = 2'(gen_input[p].u_input.gen_vc[v].read_ptr_q);
      assign slot_count = 2'(gen_input[p].u_input.gen_vc[v].slot_count_q);

      // Check the head register and every used slot
      assign head_ok = !gen_input[p].u_input.gen_vc[v].head_valid_q ||
          ((gen_input[p].u_input.gen_vc[v].head_q.inject_time == '0) &&
           (payload_to_head(gen_input[p].u_input.gen_vc[v].head_q.flit.payload).inject_time == '0));

      for (genvar slot = 0; slot < TAIL_SLOTS; slot++) begin : g_slot
        logic [1:0] offset;
        assign offset = (slot >= read_ptr) ? 2'(slot - read_ptr) : 2'(slot + TAIL_SLOTS - read_ptr);
        assign slot_ok[slot] = (offset >= slot_count) ||
            ((gen_input[p].u_input.gen_vc[v].slot_q[slot].inject_time == '0) &&
             (payload_to_head(gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.payload).inject_time ==
              '0));
      end

      assign times_zero[p][v] = head_ok && (&slot_ok) &&
          (gen_input[p].u_input.gen_vc[v].held_time_q == '0);
    end
  end

`ifdef FORMAL
  // Immediate forms for the proofs, one assertion per group to keep solver calls few
  always_comb begin
    if (rst_noc_n) begin
`ifndef WP_BOUND_ONLY
      assert (state_ok);
`endif
`ifdef WP_CHECK_DELIVERY
      assert (packet_state_ok);
`endif
`ifdef WP_CHECK_BUFFER
      assert (&{credit_for_buffered_flit, input_within_depth, output_within_credits});
`endif
`ifdef WP_CHECK_DELIVERY
      assert (&{output_contiguous, no_flit_to_edge, flit_conservation});
      assert (&times_zero);

      // Carry the bypass rules as invariants, so the induction step cannot start
      // from a link whose flit differs from the registered decision
      assert (&{link_expected, link_sent_as_ranked, bypass_carries_input, request_in_range});
`endif
`ifdef WP_CHECK_ORDER
      assert (&{watch_single_arrival, watch_single_path, watch_leaves_in_turn,
                watch_leaves_on_route});
`endif
`ifdef WP_CHECK_BYPASS
      assert (&{link_expected, link_sent_as_ranked, bypass_carries_input, request_in_range});
`endif
`ifdef WP_CHECK_CLAIM
      assert (claim_bound);
`endif
`ifdef WP_ASSUME_DELIVERY
      // Take the packet chains and stored times as given, the delivery tasks prove them
      assume (packet_state_ok);
      assume (&times_zero);
`endif
    end
  end
`else
  // Concurrent forms for simulation
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      credit_for_buffered_flit_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          rtr_link_credit[p][v] || input_refill[p][v] |->
          count_t'(rtr_link_credit[p][v]) + count_t'(input_refill[p][v]) <=
          input_occupancy_q[p][v]);
      input_within_depth_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          input_occupancy_d[p][v] <= count_t'(VC_DEPTH));
      output_within_credits_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          output_outstanding_d[p][v] <= output_advertised(p));
      output_contiguous_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          output_send[p][v] |-> rtr_link_flit[p].flit.head == !output_open_q[p][v]);
    end
    no_flit_to_edge_a :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        !port_exists(MESH_X, MESH_Y, router_x, router_y, p) |-> !rtr_link_flit[p].valid);
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_conserve
    flit_conservation_a :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) freed_count[v] == sent_count[v]);
  end

  if (BYPASS) begin : g_bypass
    for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_dir
      link_expected_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          link_rtr_flit[dir].valid |->
          in_top_q[dir].valid && flit_matches(link_rtr_flit[dir].flit, in_top_q[dir]));
      link_sent_as_ranked_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          rtr_link_flit[dir].valid |->
          out_top_q[dir].valid && flit_matches(rtr_link_flit[dir].flit, out_top_q[dir]));
      bypass_carries_input_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          pass_out[dir] |->
          link_rtr_flit[opposite(dir)].valid &&
          link_rtr_flit[opposite(dir)].flit == rtr_link_flit[dir].flit);
      request_in_range_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          rtr_link_ssr[dir].valid |->
          rtr_link_ssr[dir].hops != '0 && int'(rtr_link_ssr[dir].hops) <= int'(HOP_LIMIT) &&
          int'(rtr_link_ssr[dir].hops) <= int'(mesh_reach(MESH_X, MESH_Y, router_x, router_y, dir)));
    end
  end

  watch_single_arrival_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) watch_single_arrival);
  watch_single_path_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      |watch_arrive && watch_seen_q |->
      watch_arrive_port == watch_input_q && watch_arrive_vc == watch_vc_q);
  watch_leaves_in_turn_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      |watch_send == (watch_leave || watch_pass));
  watch_leaves_on_route_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      watch_leave || watch_pass |->
      watch_send == (NUM_PORTS'(1) << watch_route_now) && watch_send_vc &&
      watch_send_index == watch_next_q && watch_send_head == (watch_next_q == '0));
  watch_passes_straight_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      watch_pass |->
      watch_count_q == '0 && int'(watch_route_now) == int'(opposite(watch_arrive_port)));
  head_of_line_bound_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) front_losses_d <= front_limit);
  router_state_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) state_ok);
  router_packet_state_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) packet_state_ok);
  stored_times_zero_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) &times_zero);
  head_of_line_claims_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      front_claims_d <= claim_t'(HOL_CLAIMS));
`endif

endmodule
