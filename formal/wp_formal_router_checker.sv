// Router port properties for the proofs

module wp_formal_router_checker
  import wp_pkg::*;
  import wp_formal_pkg::*;
#(
    parameter int unsigned MESH_X    = 4,
    parameter int unsigned MESH_Y    = 1,
    parameter int unsigned NODE_ID   = 0,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input logic                                  clk_noc,
    input logic                                  rst_noc_n,
    input rtr_cfg_t                              regs_rtr_cfg,
    input link_t    [NUM_PORTS-1:0]              link_rtr_flit,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0] rtr_link_credit,
    input link_t    [NUM_PORTS-1:0]              rtr_link_flit,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0] link_rtr_credit
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned WAIT_W = AGING_W + 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;

  function automatic count_t input_advertised(int unsigned port);
    return (port == int'(PORT_LOCAL)) ? count_t'(VC_DEPTH) : count_t'(mesh_credits(HOP_LIMIT));
  endfunction

  function automatic count_t output_advertised(int unsigned port);
    return (port == int'(PORT_LOCAL)) ? count_t'(EJECT_DEPTH) : count_t'(mesh_credits(HOP_LIMIT));
  endfunction

  // Buffer occupancy and outstanding credits
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_occupancy_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_occupancy_d;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] output_outstanding_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] output_outstanding_d;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] input_arrive;
  logic   [NUM_PORTS-1:0][NUM_VCS-1:0] output_send;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        input_arrive[p][v] = link_rtr_flit[p].valid && (link_rtr_flit[p].flit.vc == vc_t'(v));
        output_send[p][v] = rtr_link_flit[p].valid && (rtr_link_flit[p].flit.vc == vc_t'(v));
        input_occupancy_d[p][v] = input_occupancy_q[p][v] + count_t'(input_arrive[p][v])
            - count_t'(rtr_link_credit[p][v]);
        output_outstanding_d[p][v] = output_outstanding_q[p][v] + count_t'(output_send[p][v])
            - count_t'(link_rtr_credit[p][v]);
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

  // Flits freed and flits sent per VC in one cycle
  logic [NUM_VCS-1:0][PORT_W-1:0] freed_count;
  logic [NUM_VCS-1:0][PORT_W-1:0] sent_count;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      freed_count[v] = '0;
      sent_count[v]  = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        freed_count[v] = freed_count[v] + PORT_W'(rtr_link_credit[p][v]);
        sent_count[v]  = sent_count[v] + PORT_W'(output_send[p][v]);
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
  vc_t watch_arrive_vc;
  logic watch_send_vc;
  logic watch_send_head;
  index_t watch_send_index;
  logic [PORT_W-1:0] watch_arrive_port;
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
    watch_send_vc = send_vc[watch_route_q] == watch_vc_q;
    watch_send_head = send_head[watch_route_q];
    watch_send_index = send_index[watch_route_q];
    watch_pulse = rtr_link_credit[watch_input_q][watch_vc_q];
    watch_leave = (watch_count_q != '0) && watch_pulse && (watch_ahead_q == '0);
    watch_route_d = xy_route(MESH_X, NODE_ID, arrive_dst[watch_arrive_port]);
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

      // Count the flits still ahead of the first watched flit
      if (|watch_arrive && (watch_count_q == '0) && !watch_leave) begin
        watch_ahead_q <= input_occupancy_q[watch_arrive_port][watch_arrive_vc]
            - count_t'(rtr_link_credit[watch_arrive_port][watch_arrive_vc]);
      end else if ((watch_count_q != '0) && watch_pulse && (watch_ahead_q != '0)) begin
        watch_ahead_q <= watch_ahead_q - count_t'(1);
      end

      watch_count_q <= watch_count_q + count_t'(|watch_arrive) - count_t'(watch_leave);
      if (watch_leave) watch_next_q <= watch_next_q + index_t'(1);
    end
  end

  // Head-of-line window of the first watched flit in the buffer
  logic  front_present;
  logic  front_is_head;
  logic  front_credit;
  logic  front_vc_free;
  logic  front_eligible;
  logic  front_eligible_q;
  wait_t front_losses_q;
  wait_t front_losses_d;
  wait_t front_limit;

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
    front_limit = wait_t'(regs_rtr_cfg.aging_threshold[class_of_vc(watch_vc_q)]) +
        wait_t'(HOL_ROTATION);

    // A grant in the previous cycle shows as the watched flit leaving now
    if (front_eligible_q && !watch_leave) front_losses_d = front_losses_q + wait_t'(1);
    else front_losses_d = '0;
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      front_eligible_q <= 1'b0;
      front_losses_q   <= '0;
    end else begin
      front_eligible_q <= front_eligible;
      front_losses_q   <= front_losses_d;
    end
  end

`ifdef FORMAL
  // Immediate forms for the proofs, one assertion per group to keep solver calls few
  logic buffer_ok;
  logic delivery_ok;
  logic hol_ok;

  always_comb begin
    buffer_ok   = 1'b1;
    delivery_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        buffer_ok = buffer_ok && (!rtr_link_credit[p][v] || (input_occupancy_q[p][v] != '0)) &&
            (input_occupancy_d[p][v] <= input_advertised(p)) &&
            (output_outstanding_d[p][v] <= output_advertised(p));
        delivery_ok = delivery_ok &&
            (!output_send[p][v] || (rtr_link_flit[p].flit.head == !output_open_q[p][v]));
      end
      delivery_ok = delivery_ok &&
          (port_exists(MESH_X, MESH_Y, NODE_ID, p) || !rtr_link_flit[p].valid);
    end
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      delivery_ok = delivery_ok && (freed_count[v] == sent_count[v]);
    end
    delivery_ok = delivery_ok && ((watch_arrive & (watch_arrive - 1'b1)) == '0) &&
        (!(|watch_arrive) || !watch_seen_q ||
         ((watch_arrive_port == watch_input_q) && (watch_arrive_vc == watch_vc_q))) &&
        ((|watch_send) == watch_leave) &&
        (!watch_leave || ((watch_send == (NUM_PORTS'(1) << watch_route_q)) && watch_send_vc &&
                          (watch_send_index == watch_next_q) &&
                          (watch_send_head == (watch_next_q == '0))));
    hol_ok = front_losses_d <= front_limit;
  end

  always_comb begin
    if (rst_noc_n) begin
`ifdef WP_CHECK_BUFFER
      assert (buffer_ok);
`endif
`ifdef WP_CHECK_DELIVERY
      assert (delivery_ok);
`endif
`ifdef WP_CHECK_HOL
      assert (hol_ok);
`endif
    end
  end
`else
  // Concurrent forms for simulation
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      credit_for_buffered_flit :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          rtr_link_credit[p][v] |-> input_occupancy_q[p][v] != '0);
      input_within_credits :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          input_occupancy_d[p][v] <= input_advertised(
          p
      ));
      output_within_credits :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          output_outstanding_d[p][v] <= output_advertised(
          p
      ));
      output_contiguous :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          output_send[p][v] |-> rtr_link_flit[p].flit.head == !output_open_q[p][v]);
    end
    if (!port_exists(MESH_X, MESH_Y, NODE_ID, p)) begin : g_edge
      no_flit_to_edge :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !rtr_link_flit[p].valid);
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_conserve
    flit_conservation :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) freed_count[v] == sent_count[v]);
  end

  watch_single_arrival :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) (watch_arrive & (watch_arrive - 1'b1)) == '0);
  watch_single_path :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      |watch_arrive && watch_seen_q |->
      watch_arrive_port == watch_input_q && watch_arrive_vc == watch_vc_q);
  watch_leaves_in_turn :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) |watch_send == watch_leave);
  watch_leaves_on_route :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      watch_leave |->
      watch_send == (NUM_PORTS'(1) << watch_route_q) && watch_send_vc &&
      watch_send_index == watch_next_q && watch_send_head == (watch_next_q == '0));
  head_of_line_bound :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) front_losses_d <= front_limit);
`endif

endmodule
