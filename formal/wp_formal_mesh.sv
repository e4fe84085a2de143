// Routers-only mesh with a legal node environment

module wp_formal_mesh
  import wp_pkg::*;
  import wp_formal_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 1,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT,
    localparam int unsigned NUM_NODES = MESH_X * MESH_Y,
    localparam int unsigned DST_W = $clog2(NUM_NODES)
) (
    input  logic                                   clk_noc,
    input  logic                                   rst_noc_n,
    input  logic [NUM_NODES-1:0]                   inject_valid,
    input  vc_t  [NUM_NODES-1:0]                   inject_vc,
    input  logic [NUM_NODES-1:0][       DST_W-1:0] inject_dst,
    input  logic [NUM_NODES-1:0][DATA_FLITS_W-1:0] inject_data_flits,
    input  logic [NUM_NODES-1:0][   URGENCY_W-1:0] inject_urgency,
    input  logic [NUM_NODES-1:0]                   inject_watch,
    input  logic [NUM_NODES-1:0][     NUM_VCS-1:0] eject_pop,
    output logic                                   watch_injected,
    output logic                                   watch_delivered
);

  localparam int unsigned COUNT_W = 4;

  // Node one hop away in a mesh direction, or -1 past the edge
  function automatic int neighbour_node(int node, int dir);
    int x;
    int y;
    x = node % int'(MESH_X);
    y = node / int'(MESH_X);
    case (dir)
      int'(PORT_NORTH): y = y + 1;
      int'(PORT_EAST):  x = x + 1;
      int'(PORT_SOUTH): y = y - 1;
      default:          x = x - 1;
    endcase
    if (x < 0 || y < 0 || x >= int'(MESH_X) || y >= int'(MESH_Y)) return -1;
    return y * int'(MESH_X) + x;
  endfunction

  typedef logic [COUNT_W-1:0] count_t;

  // Mesh under proof
  rtr_cfg_t regs_rtr_cfg;
  link_t [NUM_NODES-1:0] node_rtr_flit;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] rtr_node_credit;
  link_t [NUM_NODES-1:0] rtr_node_flit;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] node_rtr_credit;

  assign regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = THRESHOLD_LATENCY;
  assign regs_rtr_cfg.aging_threshold[CLASS_BULK] = THRESHOLD_BULK;

  wp_mesh #(
      .MESH_X    (MESH_X),
      .MESH_Y    (MESH_Y),
      .NODE_TABLE(default_node_table(MESH_X, MESH_Y, 1'b1)),
      .HOP_LIMIT (HOP_LIMIT)
  ) u_mesh (
      .clk_noc        (clk_noc),
      .rst_noc_n      (rst_noc_n),
      .regs_rtr_cfg   (regs_rtr_cfg),
      .node_rtr_flit  (node_rtr_flit),
      .rtr_node_credit(rtr_node_credit),
      .rtr_node_flit  (rtr_node_flit),
      .node_rtr_credit(node_rtr_credit)
  );

  // Release the node environment from a reset stage, in the same cycle as the routers
  logic rst_env_n;

  wp_rst_stage u_rst_stage (
      .clk        (clk_noc),
      .rst_async_n(rst_noc_n),
      .rst_stage_n(rst_env_n)
  );

  // Injection state per node and VC
  count_t [NUM_NODES-1:0][NUM_VCS-1:0] inject_credit_q;
  count_t [NUM_NODES-1:0][NUM_VCS-1:0] packet_left_q;
  index_t [NUM_NODES-1:0][NUM_VCS-1:0] packet_index_q;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] packet_watch_q;

  // Watched packet
  logic watch_used_q;
  node_t watch_src_q;
  node_t watch_dst_q;
  vc_t watch_vc_q;
  index_t watch_length_q;
  index_t eject_next_q;

  logic [NUM_NODES-1:0] inject_send;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] inject_spend;
  logic [NUM_NODES-1:0] inject_open;
  logic [NUM_NODES-1:0] inject_start_watch;
  index_t [NUM_NODES-1:0] inject_length;

  always_comb begin
    logic   watch_taken;
    head_t  head;
    count_t credit_now;
    watch_taken = watch_used_q;
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      vc_t vc;
      logic [DATA_FLITS_W-1:0] data_flits;
      vc = inject_vc[n];
      data_flits = (inject_data_flits[n] > DATA_FLITS_W'(MAX_DATA_FLITS)) ?
          DATA_FLITS_W'(MAX_DATA_FLITS) : inject_data_flits[n];
      inject_length[n] = index_t'(data_flits) + index_t'(1);
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        inject_spend[n][v] = 1'b0;
      end
      credit_now = inject_credit_q[n][vc] + count_t'(rtr_node_credit[n][vc]);
      inject_open[n] = packet_left_q[n][vc] != '0;
      inject_send[n] = inject_valid[n] && (credit_now != '0) &&
          (inject_open[n] || (int'(inject_dst[n]) < NUM_NODES));
      inject_start_watch[n] = inject_send[n] && !inject_open[n] && inject_watch[n] && !watch_taken;
      if (inject_start_watch[n]) watch_taken = 1'b1;
      inject_spend[n][vc] = inject_send[n];

      // Build the head or the next data flit, with only the bits a router or the checks read
      head = '0;
      head.dst = node_t'(inject_dst[n]);
      head.urgency = inject_urgency[n];
      node_rtr_flit[n] = '0;
      node_rtr_flit[n].valid = inject_send[n];
      node_rtr_flit[n].flit.vc = vc;
      if (inject_open[n]) begin
        node_rtr_flit[n].flit.tail = packet_left_q[n][vc] == count_t'(1);
        node_rtr_flit[n].flit.payload[DST_W-1:0] = inject_dst[n];
        node_rtr_flit[n].flit.payload[WATCH_BIT] = packet_watch_q[n][vc];
        node_rtr_flit[n].flit.payload[INDEX_LSB+:INDEX_W] = packet_index_q[n][vc];
      end else begin
        node_rtr_flit[n].flit.head = 1'b1;
        node_rtr_flit[n].flit.tail = data_flits == '0;
        node_rtr_flit[n].flit.payload = head_to_payload(head);
        node_rtr_flit[n].flit.payload[WATCH_BIT] = inject_start_watch[n];
        node_rtr_flit[n].flit.payload[INDEX_LSB+:INDEX_W] = '0;
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_env_n) begin
    if (!rst_env_n) begin
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          inject_credit_q[n][v] <= count_t'(VC_DEPTH);
        end
      end
      packet_left_q  <= '0;
      packet_index_q <= '0;
      packet_watch_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          inject_credit_q[n][v] <= inject_credit_q[n][v] + count_t'(rtr_node_credit[n][v])
              - count_t'(inject_spend[n][v]);
          if (inject_spend[n][v] && inject_open[n]) begin
            packet_left_q[n][v]  <= packet_left_q[n][v] - count_t'(1);
            packet_index_q[n][v] <= packet_index_q[n][v] + index_t'(1);
          end else if (inject_spend[n][v]) begin
            packet_left_q[n][v]  <= count_t'(inject_length[n]) - count_t'(1);
            packet_index_q[n][v] <= index_t'(1);
            packet_watch_q[n][v] <= inject_start_watch[n];
          end
        end
      end
    end
  end

  // Ejection buffers return credits from a flop, never more than they hold
  count_t [NUM_NODES-1:0][NUM_VCS-1:0] eject_held_q;
  logic   [NUM_NODES-1:0][NUM_VCS-1:0] eject_return_q;
  logic   [NUM_NODES-1:0][NUM_VCS-1:0] eject_return_d;

  always_comb begin
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        eject_return_d[n][v] = eject_pop[n][v] && (eject_held_q[n][v] != '0);
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_env_n) begin
    if (!rst_env_n) begin
      eject_held_q   <= '0;
      eject_return_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          eject_held_q[n][v] <= eject_held_q[n][v] + count_t'(rtr_node_flit[n].valid &&
              (rtr_node_flit[n].flit.vc == vc_t'(v))) - count_t'(eject_return_d[n][v]);
        end
      end
      eject_return_q <= eject_return_d;
    end
  end

  assign node_rtr_credit = eject_return_q;

  // Watched packet at injection and ejection
  logic [NUM_NODES-1:0] eject_watch;
  logic [NUM_NODES-1:0] eject_other;
  index_t [NUM_NODES-1:0] eject_index;
  logic eject_open;

  always_comb begin
    eject_open = (eject_next_q != '0) && (eject_next_q != watch_length_q);
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      eject_watch[n] = rtr_node_flit[n].valid && flit_watched(rtr_node_flit[n].flit.payload);
      eject_index[n] = flit_index(rtr_node_flit[n].flit.payload);
      eject_other[n] = rtr_node_flit[n].valid && !flit_watched(rtr_node_flit[n].flit.payload) &&
          (rtr_node_flit[n].flit.vc == watch_vc_q) && (node_t'(n) == watch_dst_q);
    end
  end

  always_ff @(posedge clk_noc or negedge rst_env_n) begin
    if (!rst_env_n) begin
      watch_used_q   <= 1'b0;
      watch_src_q    <= '0;
      watch_dst_q    <= '0;
      watch_vc_q     <= '0;
      watch_length_q <= '0;
      eject_next_q   <= '0;
    end else begin
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        if (inject_start_watch[n]) begin
          watch_used_q   <= 1'b1;
          watch_src_q    <= node_t'(n);
          watch_dst_q    <= node_t'(inject_dst[n]);
          watch_vc_q     <= inject_vc[n];
          watch_length_q <= inject_length[n];
        end
      end
      if (|eject_watch) eject_next_q <= eject_next_q + index_t'(1);
    end
  end

  assign watch_injected  = watch_used_q;
  assign watch_delivered = watch_used_q && (eject_next_q == watch_length_q);

`ifdef FORMAL
  // Keep the watched-path invariants out of the simulations, where their
  // hierarchical taps and per-node loops slow the run past its time limit.
  // They are proof aids, and the properties they support run as concurrent
  // forms in the router checker and below.

  // Watched flits sent by the source node so far
  index_t watch_sent;
  logic   watch_source_ok;

  always_comb begin
    watch_sent = watch_used_q ? watch_length_q : '0;
    watch_source_ok = watch_used_q ?
        ((watch_length_q != '0) && (int'(watch_length_q) <= MAX_DATA_FLITS + 1) &&
         (int'(watch_src_q) < NUM_NODES) && (int'(watch_dst_q) < NUM_NODES)) :
        ((watch_src_q == '0) && (watch_dst_q == '0) && (watch_vc_q == '0) &&
         (watch_length_q == '0) && (eject_next_q == '0));
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        logic source;
        source = watch_used_q && (node_t'(n) == watch_src_q) && (vc_t'(v) == watch_vc_q);
        watch_source_ok = watch_source_ok && (!packet_watch_q[n][v] || source);
        if (source && packet_watch_q[n][v] && (packet_left_q[n][v] != '0)) begin
          watch_sent = packet_index_q[n][v];
          watch_source_ok = watch_source_ok && (packet_index_q[n][v] != '0) &&
              (int'(packet_index_q[n][v]) + int'(packet_left_q[n][v]) == int'(watch_length_q));
        end
      end
    end
  end

  // Every router on the XY path from source to destination has received the flits that
  // its upstream router has sent, and no other router has seen a watched flit
  logic [NUM_NODES-1:0] watch_node_ok;
  index_t [NUM_NODES-1:0] watch_next;

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_watch_node
    localparam coord_t X = coord_t'(n % MESH_X);
    localparam coord_t Y = coord_t'(n / MESH_X);

    logic seen;
    port_e input_port;
    vc_t vc;
    port_e route;
    count_t count;
    logic last_tail;
    node_t head_dst;
    count_t [NUM_PORTS-1:0][NUM_VCS-1:0] occupancy;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_open;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0] leave_open;
    logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] leave_route;
    node_t [NUM_PORTS-1:0][NUM_VCS-1:0] leave_dst;
    node_t [NUM_PORTS-1:0][NUM_VCS-1:0] out_dst;
    index_t [NUM_DIRS-1:0] upstream_next;

    assign seen = u_mesh.gen_node[n].u_router.u_formal_checker.watch_seen_q;
    assign input_port = u_mesh.gen_node[n].u_router.u_formal_checker.watch_input_q;
    assign vc = u_mesh.gen_node[n].u_router.u_formal_checker.watch_vc_q;
    assign route = u_mesh.gen_node[n].u_router.u_formal_checker.watch_route_q;
    assign count = u_mesh.gen_node[n].u_router.u_formal_checker.watch_count_q;
    assign watch_next[n] = u_mesh.gen_node[n].u_router.u_formal_checker.watch_next_q;
    assign output_open = u_mesh.gen_node[n].u_router.u_formal_checker.output_open_q;
    assign leave_open = u_mesh.gen_node[n].u_router.u_formal_checker.leave_open_q;
    assign leave_route = u_mesh.gen_node[n].u_router.u_formal_checker.leave_route_q;
    assign leave_dst = u_mesh.gen_node[n].u_router.u_formal_checker.leave_dst_q;
    assign out_dst = u_mesh.gen_node[n].u_router.u_formal_checker.out_dst_q;
    assign last_tail = u_mesh.gen_node[n].u_router.u_formal_order.watch_last_tail;
    assign head_dst = u_mesh.gen_node[n].u_router.u_formal_order.watch_head_dst;
    assign occupancy = u_mesh.gen_node[n].u_router.u_formal_order.tap_occupancy;

    for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_upstream
      localparam int UPSTREAM = neighbour_node(n, dir);
      if (UPSTREAM >= 0) begin : g_link
        assign upstream_next[dir] = watch_next[UPSTREAM];
      end else begin : g_edge
        assign upstream_next[dir] = '0;
      end
    end

    always_comb begin
      coord_t src_x;
      coord_t src_y;
      coord_t dst_x;
      coord_t dst_y;
      logic on_row;
      logic on_column;
      logic on_path;
      port_e path_input;
      index_t arrived;
      logic ok;
      src_x = coord_t'(32'(watch_src_q) % MESH_X);
      src_y = coord_t'(32'(watch_src_q) / MESH_X);
      dst_x = coord_t'(32'(watch_dst_q) % MESH_X);
      dst_y = coord_t'(32'(watch_dst_q) / MESH_X);

      // Place the router on the path and find the input the packet takes
      on_row = (Y == src_y) && (((X >= src_x) && (X <= dst_x)) || ((X <= src_x) && (X >= dst_x)));
      on_column = (X == dst_x) &&
          (((Y >= src_y) && (Y <= dst_y)) || ((Y <= src_y) && (Y >= dst_y)));
      on_path = watch_used_q && (on_row || on_column);
      if (node_t'(n) == watch_src_q) begin
        path_input = PORT_LOCAL;
        arrived = watch_sent;
      end else begin
        if ((Y == src_y) && (X != src_x)) path_input = (src_x < X) ? PORT_WEST : PORT_EAST;
        else path_input = (src_y < Y) ? PORT_SOUTH : PORT_NORTH;
        arrived = upstream_next[path_input[1:0]];
      end

      ok = on_path || !seen;
      if (on_path) ok = ok && (int'(watch_next[n]) + int'(count) == int'(arrived));
      if (seen) begin
        ok = ok && (input_port == path_input) && (vc == watch_vc_q) &&
            (route == xy_route(X, Y, dst_x, dst_y));
      end
      if (watch_used_q && (node_t'(n) == watch_dst_q)) ok = ok && (eject_next_q == watch_next[n]);

      // The run in the buffer ends at the tail exactly when it holds the last index
      if (count != '0) begin
        ok = ok && (last_tail == (int'(watch_next[n]) + int'(count) == int'(watch_length_q)));
        if (watch_next[n] == '0) ok = ok && (head_dst == watch_dst_q);
      end

      // A packet part way through holds its output VC and the chain of its input VC, and
      // its input VC is empty until its next flit arrives
      if ((watch_next[n] != '0) && (watch_next[n] != watch_length_q)) begin
        ok = ok && ((count != '0) || (occupancy[input_port][vc] == '0)) &&
            output_open[route][vc] && (out_dst[route][vc] == watch_dst_q) &&
            leave_open[input_port][vc] &&
            (leave_route[input_port][vc] == (NUM_PORTS'(1) << route)) &&
            (leave_dst[input_port][vc] == watch_dst_q);
      end
      watch_node_ok[n] = ok;
    end
  end

  logic watch_path_ok;

  assign watch_path_ok = watch_source_ok && (&watch_node_ok);
`endif

  // Credits of every link add up across its two ends
  logic [NUM_NODES-1:0][NUM_VCS-1:0] node_link_ok;
  logic [NUM_NODES-1:0][NUM_DIRS-1:0][NUM_VCS-1:0] mesh_link_ok;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] node_packet_ok;
  logic [NUM_NODES-1:0][NUM_DIRS-1:0][NUM_VCS-1:0] mesh_packet_ok;
  logic links_ok;
  logic link_packets_ok;

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_link_node
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_link_vc
      assign node_link_ok[n][v] = (inject_credit_q[n][v] <= count_t'(VC_DEPTH)) &&
          (eject_held_q[n][v] <= count_t'(EJECT_DEPTH)) && (inject_credit_q[n][v] +
          u_mesh.gen_node[n].u_router.u_formal_checker.input_occupancy_q[PORT_LOCAL][v] ==
          count_t'(VC_DEPTH)) &&
          (u_mesh.gen_node[n].u_router.u_formal_checker.output_outstanding_q[PORT_LOCAL][v] ==
           eject_held_q[n][v] + count_t'(eject_return_q[n][v]));

      // Packets open at a node are open at its router input
      assign node_packet_ok[n][v] = (packet_left_q[n][v] != '0) ==
          (u_mesh.gen_node[n].u_router.u_formal_checker.tap_held_open[PORT_LOCAL][v]);
    end

    for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_link_dir
      localparam int NEXT = neighbour_node(n, dir);
      localparam int unsigned BACK = opposite(dir);

      if (NEXT >= 0 && HOP_LIMIT == 1) begin : g_link
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_link_vc
          assign mesh_link_ok[n][dir][v] =
              u_mesh.gen_node[n].u_router.u_formal_checker.output_outstanding_q[dir][v] ==
              u_mesh.gen_node[NEXT].u_router.u_formal_checker.input_occupancy_q[BACK][v];
          assign mesh_packet_ok[n][dir][v] =
              u_mesh.gen_node[n].u_router.u_formal_checker.output_open_q[dir][v] ==
              (u_mesh.gen_node[NEXT].u_router.u_formal_checker.tap_held_open[BACK][v]);
        end
      end else if (NEXT >= 0) begin : g_bypass_link
        logic link_view_ok;

        // Both ends ranked the same top request for the link in the previous cycle
        assign link_view_ok =
            (u_mesh.gen_node[n].u_router.u_formal_checker.out_top_q[dir].valid ==
             u_mesh.gen_node[NEXT].u_router.u_formal_checker.in_top_q[BACK].valid) &&
            (!u_mesh.gen_node[n].u_router.u_formal_checker.out_top_q[dir].valid ||
             ((u_mesh.gen_node[n].u_router.u_formal_checker.out_top_q[dir] ==
               u_mesh.gen_node[NEXT].u_router.u_formal_checker.in_top_q[BACK]) &&
              (u_mesh.gen_node[n].u_router.u_formal_checker.out_top_distance_q[dir] + 1'b1 ==
               u_mesh.gen_node[NEXT].u_router.u_formal_checker.in_top_distance_q[BACK])));

        // Credits lent equal the receiver's flits outside the landing slot, and the
        // landing token is held, spent in traversal or lent, exactly once
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_link_vc
          logic [1:0] token_count;
          assign token_count =
              2'(u_mesh.gen_node[n].u_router.u_formal_checker.tap_token_q[dir][v]) +
              2'(u_mesh.gen_node[n].u_router.u_formal_checker.token_spend_q[dir][v]) +
              2'(u_mesh.gen_node[NEXT].u_router.u_formal_checker.landing_used[BACK][v]);
          assign mesh_link_ok[n][dir][v] = link_view_ok && (token_count == 2'd1) &&
              (u_mesh.gen_node[n].u_router.u_formal_checker.output_outstanding_q[dir][v] +
               count_t'(u_mesh.gen_node[NEXT].u_router.u_formal_checker.landing_used[BACK][v]) ==
               u_mesh.gen_node[NEXT].u_router.u_formal_checker.input_occupancy_q[BACK][v]);
          assign mesh_packet_ok[n][dir][v] =
              (u_mesh.gen_node[n].u_router.u_formal_checker.output_open_q[dir][v] ==
               (u_mesh.gen_node[NEXT].u_router.u_formal_checker.tap_held_open[BACK][v])) &&
              (!u_mesh.gen_node[n].u_router.u_formal_checker.output_open_q[dir][v] ||
               (u_mesh.gen_node[n].u_router.u_formal_checker.out_dst_q[dir][v] ==
                u_mesh.gen_node[NEXT].u_router.u_formal_checker.in_dst_q[BACK][v]));
        end
      end else begin : g_no_link
        assign mesh_link_ok[n][dir]   = '1;
        assign mesh_packet_ok[n][dir] = '1;
      end
    end
  end

  assign links_ok = (&node_link_ok) && (&mesh_link_ok);
  assign link_packets_ok = (&node_packet_ok) && (&mesh_packet_ok);

  // Every router leaves reset with the environment. The proofs need this invariant, because the
  // induction otherwise starts from states in which the reset stages disagree.
  logic [NUM_NODES-1:0] stage_agrees;

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_stage
    assign stage_agrees[n] = u_mesh.gen_node[n].u_router.rst_router_n == rst_env_n;
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk_noc) reset_done_q <= 1'b1;

  always_comb begin
    assume (rst_noc_n == reset_done_q);
    assert (&stage_agrees);
  end

  // Immediate form for the proofs, one assertion for the ejection checks
  logic eject_ok;

  always_comb begin
    eject_ok = (eject_watch & (eject_watch - 1'b1)) == '0;
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      if (eject_watch[n]) begin
        eject_ok = eject_ok && watch_used_q && (node_t'(n) == watch_dst_q) &&
            (rtr_node_flit[n].flit.vc == watch_vc_q) &&
            (eject_index[n] == eject_next_q) &&
            (eject_next_q != watch_length_q) && (rtr_node_flit[n].flit.head == (eject_next_q == '0))
            && (rtr_node_flit[n].flit.tail == (eject_next_q + index_t'(1) == watch_length_q));
      end
      eject_ok = eject_ok && !(eject_other[n] && eject_open);
    end
  end

  always_comb begin
    if (rst_env_n) begin
`ifndef WP_BOUND_ONLY
      assert (links_ok);
`endif
`ifdef WP_CHECK_DELIVERY
      assert (link_packets_ok);
`endif
`ifdef WP_CHECK_ORDER
      assert (eject_ok);
      assert (watch_path_ok);
`endif
    end
  end

`else
  // Concurrent forms for simulation
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_node
    eject_watch_in_order :
    assert property (@(posedge clk_noc) disable iff (!rst_env_n)
        eject_watch[n] |->
        watch_used_q && node_t'(n) == watch_dst_q &&
        rtr_node_flit[n].flit.vc == watch_vc_q &&
        eject_index[n] == eject_next_q && eject_next_q != watch_length_q &&
        rtr_node_flit[n].flit.head == (eject_next_q == '0) &&
        rtr_node_flit[n].flit.tail == (eject_next_q + index_t'(1) == watch_length_q));
    eject_watch_contiguous :
    assert property (@(posedge clk_noc) disable iff (!rst_env_n) !(eject_other[n] && eject_open));
  end

  eject_watch_single :
  assert property (@(posedge clk_noc) disable iff (!rst_env_n) (eject_watch & (eject_watch - 1'b1)) == '0);

  stages_agree :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) &stage_agrees);

  link_credits_balance :
  assert property (@(posedge clk_noc) disable iff (!rst_env_n) links_ok);
  link_packets_open :
  assert property (@(posedge clk_noc) disable iff (!rst_env_n) link_packets_ok);
`endif

endmodule
