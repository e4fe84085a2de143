// Router progress properties and invariants

module wp_formal_progress_inv
  import wp_pkg::*;
  import wp_formal_pkg::*;
#(
    parameter int unsigned MESH_X    = 4,
    parameter int unsigned MESH_Y    = 1,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input logic                                   clk_noc,
    input logic                                   rst_noc_n,
    input coord_t                                 router_x,
    input coord_t                                 router_y,
    input rtr_cfg_t                               regs_rtr_cfg,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0] link_rtr_credit,
    input rtr_front_t [NUM_PORTS-1:0][NUM_VCS-1:0] router_front,
    input logic       [ NUM_DIRS-1:0][NUM_VCS-1:0] router_token_avail
);

  localparam logic BYPASS = HOP_LIMIT > 1;
  localparam int unsigned NUM_REQ = NUM_PORTS * NUM_VCS;
  localparam int unsigned TAIL_SLOTS = VC_DEPTH - 1;
  localparam int unsigned LOSS_W = 7;
  localparam coord_table_t COLUMN = column_table(MESH_X);
  localparam coord_table_t ROW = row_table(MESH_X);

  // Lost cycles after aging: one rotation in the setup cycle, or two cycles per pick and the
  // stale pick when allocation runs a cycle ahead
  localparam int unsigned ROTATION_LOSSES = BYPASS ? 2 * (NUM_REQ + 1) + 1 : NUM_REQ + 1;

  typedef logic [LOSS_W-1:0] loss_t;
  typedef logic [$clog2(NUM_REQ)-1:0] req_index_t;

  // Route from here toward a destination, as the input unit plans a head
  function automatic logic [NUM_PORTS-1:0] dst_route(node_t dst);
    logic [NUM_PORTS-1:0] route;
    route = '0;
    if (int'(dst) >= int'(MESH_X * MESH_Y)) route[PORT_LOCAL] = 1'b1;
    else route[xy_route(router_x, router_y, COLUMN[dst], ROW[dst])] = 1'b1;
    return route;
  endfunction

  // Every output of a route is one that XY routing can take from this input
  function automatic logic route_legal(logic [NUM_PORTS-1:0] route, int unsigned port);
    logic legal;
    legal = 1'b1;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      if (route[out] && !xy_path(out, port)) legal = 1'b0;
    end
    return legal;
  endfunction

  function automatic req_index_t onehot_index(logic [NUM_REQ-1:0] vector);
    req_index_t index;
    index = '0;
    for (int unsigned bit_index = 0; bit_index < NUM_REQ; bit_index++) begin
      if (vector[bit_index]) index = index | req_index_t'(bit_index);
    end
    return index;
  endfunction

  // Router state read by the invariants
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] tap_credit_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_output_held_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_setup_grant;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][AGING_W-1:0] tap_wait_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_aged_q;
  logic [NUM_REQ-1:0] tap_rotation_pointer_q;
  logic [NUM_REQ-1:0] tap_rotation_pick_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_grant_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] tap_select_q;
  logic tap_rotation_keep_q;
  rtr_cand_t [NUM_PORTS-1:0] tap_cand_q;
  rtr_pos_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_pop_count_q;

  assign tap_credit_count_q = u_credit.credit_count_q;
  assign tap_output_held_q = u_setup.output_held_q;
  assign tap_setup_grant = u_setup.grant;
  assign tap_wait_count_q = u_setup.wait_count_q;
  assign tap_aged_q = u_setup.aged_q;
  assign tap_rotation_pointer_q = u_alloc.rotation_pointer;
  assign tap_rotation_pick_q = u_alloc.rotation_turn;
  assign tap_grant_q = u_credit.alloc_input_grant_q;
  assign tap_select_q = u_xbar.alloc_xbar_select_q;
  assign tap_rotation_keep_q = u_alloc.rotation_keep_q;
  assign tap_cand_q = u_setup.alloc_setup_cand;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tap_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_tap_vc
      assign tap_pop_count_q[p][v] = gen_input[p].u_input.gen_vc[v].pop_count_q;
    end
  end

  // Eligibility of the front flit of every VC in its setup cycle
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] front_eligible;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] front_lost;
  loss_t [NUM_PORTS-1:0][NUM_VCS-1:0] loss_count_q;
  loss_t [NUM_PORTS-1:0][NUM_VCS-1:0] loss_count_d;
  loss_t [NUM_PORTS-1:0][NUM_VCS-1:0] aged_loss_count_q;
  loss_t [NUM_PORTS-1:0][NUM_VCS-1:0] aged_loss_count_d;
  loss_t [NUM_PORTS-1:0][NUM_VCS-1:0] loss_threshold;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        logic resource;
        logic vc_free;
        resource = 1'b0;
        vc_free = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (router_front[p][v].plan.route[out]) begin
            resource = resource || (tap_credit_count_q[out][v] != '0) || link_rtr_credit[out][v];
            vc_free = vc_free || !tap_output_held_q[out][v];
            if (BYPASS && out < NUM_DIRS && router_front[p][v].plan.hops > hops_t'(1)) begin
              resource = resource || router_token_avail[out%NUM_DIRS][v];
            end
          end
        end
        front_eligible[p][v] = router_front[p][v].valid && resource &&
            (!router_front[p][v].head || vc_free);
        front_lost[p][v] = front_eligible[p][v] && !tap_setup_grant[p][v];
        loss_threshold[p][v] = loss_t'(regs_rtr_cfg.aging_threshold[class_of_vc(vc_t'(v))]);

        // Count consecutive lost cycles, and those in which the flit was already aged
        loss_count_d[p][v] = front_lost[p][v] ? loss_count_q[p][v] + loss_t'(1) : '0;
        aged_loss_count_d[p][v] = (front_lost[p][v] && tap_aged_q[p][v]) ?
            aged_loss_count_q[p][v] + loss_t'(1) : front_lost[p][v] ? aged_loss_count_q[p][v] : '0;
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      loss_count_q      <= '0;
      aged_loss_count_q <= '0;
    end else begin
      loss_count_q      <= loss_count_d;
      aged_loss_count_q <= aged_loss_count_d;
    end
  end

  // Head-of-line bound per VC
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] loss_within_bound;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        loss_within_bound[p][v] = loss_count_d[p][v] <=
            loss_threshold[p][v] + loss_t'(ROTATION_LOSSES);
      end
    end
  end

  // Aging state: the wait counter covers every consecutive loss, the aged bit follows the
  // threshold, and losses counted after aging follow the aged bit
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] aging_consistent;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        aging_consistent[p][v] =
            (32'(loss_count_q[p][v]) <= 32'(tap_wait_count_q[p][v])) &&
            (tap_aged_q[p][v] == (32'(tap_wait_count_q[p][v]) > 32'(loss_threshold[p][v]))) &&
            (tap_aged_q[p][v] || (aged_loss_count_q[p][v] == '0)) &&
            (aged_loss_count_q[p][v] <= loss_count_q[p][v]) &&
            (32'(loss_count_q[p][v]) <=
             32'(aged_loss_count_q[p][v]) + 32'(loss_threshold[p][v]) + 32'd1);
      end
    end
  end

  // An aged VC holds its front flit in the head register until its grant
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] aged_front;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_aged_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_aged_vc
      assign aged_front[p][v] = !BYPASS || !tap_aged_q[p][v] ||
          (gen_input[p].u_input.gen_vc[v].head_valid_q && !tap_grant_q[p][v]);
    end
  end

  // Rotation state: pointer and pick are one-hot, and an aged flit that keeps losing is
  // the registered pick or draws the pointer one step nearer with every loss
  logic rotation_onehot;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_approaches;

  always_comb begin
    req_index_t pointer;
    rotation_onehot = ($countones(tap_rotation_pointer_q) == 1) &&
        ($countones(tap_rotation_pick_q) <= 1);
    pointer = onehot_index(tap_rotation_pointer_q);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        int unsigned index;
        int unsigned distance;
        index = p * NUM_VCS + v;
        distance = (index >= 32'(pointer)) ? index - 32'(pointer) : index + NUM_REQ - 32'(pointer);
        rotation_approaches[p][v] = BYPASS || (aged_loss_count_q[p][v] == '0) ||
            tap_rotation_pick_q[index] ||
            (distance + 32'(aged_loss_count_q[p][v]) <= NUM_REQ - 1);
      end
    end
  end

  // Rotation ranking one cycle ahead: an aged VC that keeps losing has at most
  // ROTATION_LOSSES - 1 aged losses in all. Its remaining losses are none while it is an
  // aged candidate at the front. Otherwise they are at most three for the pick in use, three
  // for every VC of an existing input from the pointer up to it, and three for its own pick,
  // or two and one where the pick in use is kept or no pick is in use. A pick lasts three
  // cycles where it is passed over twice, because a credit returned while none is due and a
  // credit taken by another candidate leave it without a held credit in allocation. These
  // sizes have at most three inputs per router, and the slack of the bound covers the third
  // cycle only there.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rotation_ranked;
  logic [NUM_REQ-1:0] request_exists;

  always_comb begin
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      request_exists[index] = port_exists(MESH_X, MESH_Y, router_x, router_y, index / NUM_VCS);
    end
  end

  always_comb begin
    req_index_t pointer;
    logic turn_none;
    pointer = onehot_index(tap_rotation_pointer_q);
    turn_none = (tap_rotation_pick_q == '0);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        int unsigned index;
        int unsigned distance;
        int unsigned remaining;
        logic aged_candidate;
        index = p * NUM_VCS + v;
        distance = 0;
        for (int unsigned step = 0; step < NUM_REQ; step++) begin
          if ((step < ((index >= 32'(pointer)) ? index - 32'(pointer) :
                       index + NUM_REQ - 32'(pointer))) &&
              request_exists[(32'(pointer) + step) % NUM_REQ]) begin
            distance++;
          end
        end
        aged_candidate = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (tap_cand_q[out].valid && tap_cand_q[out].port[p] &&
              (tap_cand_q[out].vc == vc_t'(v)) && tap_cand_q[out].aged &&
              (tap_cand_q[out].pos == tap_pop_count_q[p][v] + rtr_pos_t'(tap_grant_q[p][v]))) begin
            aged_candidate = 1'b1;
          end
        end
        if (aged_candidate) begin
          remaining = 0;
        end else if (tap_rotation_pick_q[index]) begin
          remaining = tap_rotation_keep_q ? 2 : 3;
        end else begin
          remaining = (turn_none ? 1 : tap_rotation_keep_q ? 2 : 3) + 3 * distance + 3;
        end
        rotation_ranked[p][v] = !BYPASS || !tap_aged_q[p][v] ||
            (32'(aged_loss_count_q[p][v]) + remaining <= ROTATION_LOSSES - 1);
      end
    end
  end

  // Allocation one cycle ahead: the copies of fill and read position beside the
  // allocator follow the buffers, the rotation registers are one-hot, and every input
  // with a registered candidate notes its VC and position
  logic pipeline_consistent;

  if (BYPASS) begin : g_ahead
    logic [NUM_PORTS-1:0] own_matches;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0] copy_matches;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_copy_port
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_copy_vc
        assign copy_matches[p][v] =
            (32'(u_alloc.gen_ahead.fill_q[p][v]) ==
             32'(gen_input[p].u_input.gen_vc[v].head_valid_q) +
             32'(gen_input[p].u_input.gen_vc[v].slot_count_q)) &&
            (u_alloc.gen_ahead.read_pos_q[p][v] == tap_pop_count_q[p][v]);
      end
    end

    always_comb begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        logic named;
        logic agrees;
        named = 1'b0;
        agrees = 1'b1;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (tap_cand_q[out].valid && tap_cand_q[out].port[p]) begin
            named = 1'b1;
            agrees = agrees &&
                (u_alloc.gen_ahead.own_vc_q[p] == (NUM_VCS'(1) << tap_cand_q[out].vc)) &&
                (u_alloc.gen_ahead.own_pos_q[p] == tap_cand_q[out].pos);
          end
        end
        own_matches[p] = agrees && (named || (u_alloc.gen_ahead.own_vc_q[p] == '0));
      end
    end

    // Every registered candidate names the front flit of its VC, or the flit behind it where
    // allocation ran behind its own candidate, and only a front flit carries the aged bit. A
    // VC that aged in the last cycle may still have its unaged candidate, but no aged loss.
    logic [NUM_PORTS-1:0] cand_placed;

    always_comb begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        logic ok;
        ok = 1'b1;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (tap_cand_q[out].valid && tap_cand_q[out].port[p]) begin
            logic behind;
            int unsigned v;
            behind = u_alloc.gen_ahead.pick_behind_q[p];
            v = 32'(tap_cand_q[out].vc);
            ok = ok && (tap_cand_q[out].pos == tap_pop_count_q[p][v] + rtr_pos_t'(behind));
            if (behind) begin
              ok = ok && !tap_cand_q[out].aged &&
                  ((tap_grant_q[p] == '0) || tap_grant_q[p][v]);
            end else begin
              ok = ok && !tap_grant_q[p][v] && (!tap_cand_q[out].aged || tap_aged_q[p][v]) &&
                  (tap_cand_q[out].aged || !tap_aged_q[p][v] || (aged_loss_count_q[p][v] == '0));
            end
          end
        end
        cand_placed[out] = ok;
      end
    end

    assign pipeline_consistent = (&own_matches) && (&copy_matches) && (&cand_placed) &&
        ($countones(u_alloc.rotation_base_q) == 1) &&
        ($countones(u_alloc.rotation_offer_q) <= 1) && ($countones(u_alloc.rotation_held_q) <= 1);
  end else begin : g_now
    assign pipeline_consistent = 1'b1;
  end

  // Routes: every buffered flit and open packet routes on a path XY routing can take from
  // its input, a buffered head routes toward its own destination, and a registered grant
  // sends its flit to the output that its route names
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] routes_legal;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] grant_on_route;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_route_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_route_vc
      logic head_valid;
      logic [1:0] slot_count;
      logic [1:0] read_ptr;
      logic [TAIL_SLOTS-1:0] slot_ok;
      rtr_plan_t head_plan;
      rtr_plan_t held_plan;

      assign head_valid = gen_input[p].u_input.gen_vc[v].head_valid_q;
      assign slot_count = 2'(gen_input[p].u_input.gen_vc[v].slot_count_q);
      assign read_ptr = 2'(gen_input[p].u_input.gen_vc[v].read_ptr_q);
      assign head_plan = gen_input[p].u_input.gen_vc[v].head_q.plan;
      assign held_plan = gen_input[p].u_input.gen_vc[v].held_plan_q;

      for (genvar slot = 0; slot < TAIL_SLOTS; slot++) begin : g_slot
        logic [1:0] offset;
        rtr_plan_t slot_plan;
        logic slot_head;
        node_t slot_dst;
        assign offset = (slot >= read_ptr) ? 2'(slot - read_ptr) : 2'(slot + TAIL_SLOTS - read_ptr);
        assign slot_plan = gen_input[p].u_input.gen_vc[v].slot_q[slot].plan;
        assign slot_head = gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.head;
        assign slot_dst = gen_input[p].u_input.gen_vc[v].slot_q[slot].flit.payload[NODE_W-1:0];
        assign slot_ok[slot] = (offset >= slot_count) ||
            (route_legal(slot_plan.route, p) &&
             (!slot_head || (slot_plan.route == dst_route(slot_dst))));
      end

      assign routes_legal[p][v] = (&slot_ok) && route_legal(held_plan.route, p) &&
          (!head_valid || (route_legal(head_plan.route, p) &&
           (!gen_input[p].u_input.gen_vc[v].head_q.flit.head ||
            (head_plan.route ==
             dst_route(gen_input[p].u_input.gen_vc[v].head_q.flit.payload[NODE_W-1:0])))));

      always_comb begin
        grant_on_route[p][v] = 1'b1;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (tap_select_q[out][p] && tap_grant_q[p][v] && !head_plan.route[out]) begin
            grant_on_route[p][v] = 1'b0;
          end
        end
      end
    end
  end

  logic progress_state_ok;

  assign progress_state_ok = rotation_onehot && (&aging_consistent) && (&rotation_approaches) &&
      (&rotation_ranked) && (&aged_front) && pipeline_consistent && (BYPASS || ((&routes_legal) && (&grant_on_route)));

`ifdef FORMAL
  always_comb begin
    if (rst_noc_n) begin
`ifdef WP_CHECK_HOL
`ifndef WP_BOUND_ONLY
      assert (rotation_onehot && (&aging_consistent) && (&rotation_approaches) &&
              (BYPASS || ((&routes_legal) && (&grant_on_route))));
      assert (&rotation_ranked);
      assert (pipeline_consistent && (&aged_front));
`endif
      assert (&loss_within_bound);
`endif
    end
  end
`else
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      vc_loss_bound_a :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n) loss_within_bound[p][v]);
    end
  end

  progress_state_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) progress_state_ok);
`endif

endmodule

bind wp_router wp_formal_progress_inv #(
    .MESH_X   (MESH_X),
    .MESH_Y   (MESH_Y),
    .HOP_LIMIT(HOP_LIMIT)
) u_formal_progress (
    .clk_noc           (clk_noc),
    .rst_noc_n         (rst_router_n),
    .router_x          (router_x),
    .router_y          (router_y),
    .regs_rtr_cfg      (regs_rtr_cfg),
    .link_rtr_credit   (link_rtr_credit),
    .router_front      (input_alloc_front_setup),
    .router_token_avail(credit_alloc_token_setup)
);
