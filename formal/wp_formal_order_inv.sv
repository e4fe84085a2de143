// Watched packet invariants

module wp_formal_order_inv
  import wp_pkg::*;
  import wp_formal_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 1
) (
    input logic   clk_noc,
    input logic   rst_noc_n,
    input coord_t router_x,
    input coord_t router_y
);

  localparam int unsigned TAIL_SLOTS = VC_DEPTH - 1;
  localparam coord_table_t COLUMN = column_table(MESH_X);
  localparam coord_table_t ROW = row_table(MESH_X);
  localparam int unsigned COUNT_W = 4;

  typedef logic [COUNT_W-1:0] count_t;

  // Fields of a buffered flit that the invariants read
  typedef struct packed {
    logic watched;
    index_t index;
    logic head;
    logic tail;
    node_t dst;
    port_mask_t route;
  } view_t;

  // Route from here toward a destination, as the input unit plans a head
  function automatic port_mask_t dst_route(node_t dst);
    port_mask_t route;
    route = '0;
    if (int'(dst) >= int'(MESH_X * MESH_Y)) route[PORT_LOCAL] = 1'b1;
    else route[xy_route(router_x, router_y, COLUMN[dst], ROW[dst])] = 1'b1;
    return route;
  endfunction

  // Every output of a route is one that XY routing can take from this input
  function automatic logic route_legal(port_mask_t route, int unsigned port);
    logic legal;
    legal = 1'b1;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      if (route[out] && !xy_path(out, port)) legal = 1'b0;
    end
    return legal;
  endfunction

  function automatic view_t flit_view(flit_t flit, rtr_plan_t plan);
    view_t view;
    view.watched = flit_watched(flit.payload);
    view.index = flit_index(flit.payload);
    view.head = flit.head;
    view.tail = flit.tail;
    view.dst = flit.payload[NODE_W-1:0];
    view.route = plan.route;
    return view;
  endfunction

  // Watched packet tracker of the port checker
  logic tap_seen_q;
  port_e tap_input_q;
  vc_t tap_vc_q;
  port_e tap_route_q;
  count_t tap_count_q;
  count_t tap_ahead_q;
  index_t tap_next_q;

  assign tap_seen_q = u_formal_checker.watch_seen_q;
  assign tap_input_q = u_formal_checker.watch_input_q;
  assign tap_vc_q = u_formal_checker.watch_vc_q;
  assign tap_route_q = u_formal_checker.watch_route_q;
  assign tap_count_q = u_formal_checker.watch_count_q;
  assign tap_ahead_q = u_formal_checker.watch_ahead_q;
  assign tap_next_q = u_formal_checker.watch_next_q;

  // Packet chains of the port checker after the flits that have left
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_leave_open_q;
  port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_leave_route_q;

  assign tap_leave_open_q = u_formal_checker.leave_open_q;
  assign tap_leave_route_q = u_formal_checker.leave_route_q;

  // Router grant and crossbar state
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] tap_grant_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] tap_select_q;

  assign tap_grant_q = u_credit.alloc_input_grant_q;
  assign tap_select_q = u_xbar.alloc_xbar_select_q;

  // Buffer of every input VC as a chain, front first
  view_t [NUM_PORTS-1:0][NUM_VCS-1:0][VC_DEPTH-1:0] tap_chain;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_occupancy;
  port_mask_t [NUM_PORTS-1:0][NUM_VCS-1:0] tap_held_route;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_chain_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_chain_vc
      logic head_valid;
      logic [1:0] slot_count;
      logic [1:0] read_ptr;
      view_t [TAIL_SLOTS-1:0] slot_view;

      assign head_valid = gen_input[p].u_input.gen_vc[v].head_valid_q;
      assign slot_count = 2'(gen_input[p].u_input.gen_vc[v].slot_count_q);
      assign read_ptr = 2'(gen_input[p].u_input.gen_vc[v].read_ptr_q);
      assign tap_occupancy[p][v] = count_t'(head_valid) + count_t'(slot_count);
      assign tap_held_route[p][v] = gen_input[p].u_input.gen_vc[v].held_plan_q.route;
      assign tap_chain[p][v][0] = flit_view(gen_input[p].u_input.gen_vc[v].head_q.flit,
                                            gen_input[p].u_input.gen_vc[v].head_q.plan);

      for (genvar slot = 0; slot < TAIL_SLOTS; slot++) begin : g_slot
        assign slot_view[slot] = flit_view(gen_input[p].u_input.gen_vc[v].slot_q[slot].flit,
                                           gen_input[p].u_input.gen_vc[v].slot_q[slot].plan);
      end

      // Order the slots from the read pointer
      always_comb begin
        for (int unsigned step = 0; step < TAIL_SLOTS; step++) begin
          tap_chain[p][v][step+1] = slot_view[(32'(read_ptr)+step)%TAIL_SLOTS];
        end
      end
    end
  end

  // Watched flits of this router. They form one run in order in the chain of the tracked
  // input VC, at the place the tracker counts, and no other VC holds one.
  logic watch_last_tail;
  node_t watch_head_dst;
  logic watch_buffer_ok;

  always_comb begin
    logic ok;
    ok = (tap_seen_q == ((tap_next_q != '0) || (tap_count_q != '0)));
    ok = ok && (tap_seen_q || ((tap_input_q == PORT_LOCAL) && (tap_vc_q == '0) &&
                               (tap_route_q == PORT_LOCAL)));

    // Nothing of another packet is ahead once a watched flit has left
    ok = ok && (((tap_count_q != '0) && (tap_next_q == '0)) || (tap_ahead_q == '0));

    watch_last_tail = 1'b0;
    watch_head_dst  = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        logic tracked;
        int unsigned first;
        int unsigned last;
        tracked = tap_seen_q && (tap_input_q == port_e'(p)) && (tap_vc_q == vc_t'(v));
        first = 32'(tap_ahead_q);
        last = 32'(tap_ahead_q) + 32'(tap_count_q);

        for (int unsigned position = 0; position < VC_DEPTH; position++) begin
          logic in_run;
          view_t view;
          view = tap_chain[p][v][position];
          in_run = tracked && (position >= first) && (position < last);
          if (position < 32'(tap_occupancy[p][v])) begin
            ok = ok && (view.watched == in_run);
          end
          if (in_run) begin
            ok = ok && (view.index == tap_next_q + index_t'(position - first)) &&
                (view.head == (view.index == '0)) &&
                (view.route == (NUM_PORTS'(1) << tap_route_q)) &&
                ((position + 1 == last) || !view.tail);
          end
          if (in_run && (position + 1 == last)) watch_last_tail = view.tail;
          if (in_run && (position == first)) watch_head_dst = view.dst;
        end

        if (tracked) begin
          ok = ok && (last <= 32'(tap_occupancy[p][v]));

          // Nothing follows a run that has not reached its tail
          if (tap_count_q != '0) begin
            ok = ok && (watch_last_tail || (last == 32'(tap_occupancy[p][v])));
          end

          // A granted watched front goes to the tracked route
          if (tap_grant_q[p][v] && (tap_count_q != '0) && (tap_ahead_q == '0)) begin
            ok = ok && tap_select_q[tap_route_q][p];
          end
        end
      end
    end
    watch_buffer_ok = ok;
  end

  // Every registered grant sends its flit to the output that its route names, and at most
  // one input VC has a packet open toward each output VC before this cycle's grants. The
  // delivery group checks ownership only after the grants, which lets the induction step
  // start from two open packets of which one is about to send its tail.
  logic grants_on_route;
  logic packets_open_single;
  logic routes_legal;

  always_comb begin
    grants_on_route = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (tap_grant_q[p][v] && tap_select_q[out][p] && !tap_chain[p][v][0].route[out]) begin
            grants_on_route = 1'b0;
          end
        end
      end
    end

    // Every buffered flit and open packet routes on a path that XY routing can take from its
    // input, and every buffered head toward its own destination. The crossbar has no path for
    // a turn back, so a grant on one would send an empty flit.
    routes_legal = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        routes_legal = routes_legal && route_legal(tap_held_route[p][v], p);
        for (int unsigned position = 0; position < VC_DEPTH; position++) begin
          if (position < 32'(tap_occupancy[p][v])) begin
            routes_legal = routes_legal && route_legal(tap_chain[p][v][position].route, p) &&
                (!tap_chain[p][v][position].head ||
                 (tap_chain[p][v][position].route == dst_route(tap_chain[p][v][position].dst)));
          end
        end
      end
    end

    packets_open_single = 1'b1;
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        port_mask_t owners;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          owners[p] = tap_leave_open_q[p][v] && tap_leave_route_q[p][v][out];
        end
        packets_open_single = packets_open_single && ((owners & (owners - 1'b1)) == '0);
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_noc_n) begin
`ifdef WP_CHECK_ORDER
      assert (watch_buffer_ok);
      assert (grants_on_route && packets_open_single && routes_legal);
`endif
`ifdef WP_ASSUME_DELIVERY
      // Take the routes and open packets as given, the order tasks prove them
      assume (grants_on_route && packets_open_single && routes_legal);
`endif
    end
  end
`else
  order_route_state_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      grants_on_route && packets_open_single && routes_legal);
  watch_buffer_state_a :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) watch_buffer_ok);
`endif

endmodule
