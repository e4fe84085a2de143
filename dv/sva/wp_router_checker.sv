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
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_valid_setup,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_head_setup,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] input_alloc_route_setup,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_credit_spend_setup,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_input_grant_q,
    input logic     [NUM_PORTS-1:0][NUM_PORTS-1:0]                alloc_xbar_select_q,
    input logic     [NUM_PORTS-1:0][  NUM_VCS-1:0][ CREDIT_W-1:0] credit_count_q
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned WAIT_W = AGING_W + 2;
  localparam int unsigned HOL_SLACK = NUM_PORTS * NUM_VCS + 1;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t advertised(int unsigned out);
    return (out == int'(PORT_LOCAL)) ? count_t'(EJECT_DEPTH) : count_t'(mesh_credits(HOP_LIMIT));
  endfunction

  // Reference state rebuilt from the router ports
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] input_occupancy_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] output_outstanding_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] output_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] output_owner_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] eligible_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][WAIT_W-1:0] lost_count_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][AGING_W-1:0] wait_threshold_q;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] arrive;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sent;
  logic [NUM_PORTS-1:0][PORT_W-1:0] sent_from;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] held_now;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_now;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] eligible;

  // Decode the flits on the links
  always_comb begin
    arrive = '0;
    sent = '0;
    sent_from = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (link_rtr_flit[port].valid) arrive[port][link_rtr_flit[port].flit.vc] = 1'b1;
      if (rtr_link_flit[port].valid) sent[port][rtr_link_flit[port].flit.vc] = 1'b1;
      for (int unsigned source = 0; source < NUM_PORTS; source++) begin
        if (alloc_xbar_select_q[port][source]) sent_from[port] = PORT_W'(source);
      end
    end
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
            (output_outstanding_q[out][vc] + count_t'(sent[out][vc]));
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic has_credit;
        logic vc_free;
        has_credit = 1'b0;
        vc_free = 1'b0;
        for (int unsigned out = 0; out < NUM_PORTS; out++) begin
          if (input_alloc_route_setup[port][vc][out]) begin
            has_credit = has_credit | credit_now[out][vc];
            vc_free = vc_free | !held_now[out][vc];
          end
        end
        eligible[port][vc] = input_alloc_valid_setup[port][vc] && has_credit &&
            (!input_alloc_head_setup[port][vc] || vc_free);
      end
    end
  end

  // Track buffers, credits and packets
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      input_occupancy_q <= '0;
      output_outstanding_q <= '0;
      input_open_q <= '0;
      output_open_q <= '0;
      output_owner_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          input_occupancy_q[port][vc] <= input_occupancy_q[port][vc] +
              count_t'(arrive[port][vc]) - count_t'(rtr_link_credit[port][vc]);
          output_outstanding_q[port][vc] <= output_outstanding_q[port][vc] +
              count_t'(sent[port][vc]) - count_t'(link_rtr_credit[port][vc]);
          if (arrive[port][vc]) begin
            input_open_q[port][vc] <= !link_rtr_flit[port].flit.tail;
          end
          if (sent[port][vc]) begin
            output_open_q[port][vc]  <= !rtr_link_flit[port].flit.tail;
            output_owner_q[port][vc] <= sent_from[port];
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

    // A sent flit carries the VC that its input was granted
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        rtr_link_flit[port].valid |->
        alloc_input_grant_q[sent_from[port]][rtr_link_flit[port].flit.vc])
    else $error("output %0d flit VC differs from the grant", port);

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_vc
      // No flit arrives at a full buffer
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          arrive[port][vc] |->
          (input_occupancy_q[port][vc] - count_t'(rtr_link_credit[port][vc])) < count_t'(VC_DEPTH))
      else $error("input %0d VC %0d written while full", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          rtr_link_credit[port][vc] |-> input_occupancy_q[port][vc] != '0)
      else $error("input %0d VC %0d returned a credit for an empty buffer", port, vc);

      // No flit leaves without a credit of the receiver
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          sent[port][vc] |-> output_outstanding_q[port][vc] < advertised(
          port
      ))
      else $error("output %0d VC %0d sent without a credit", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          link_rtr_credit[port][vc] |-> output_outstanding_q[port][vc] != '0)
      else $error("output %0d VC %0d got a credit it did not lend", port, vc);

      // Credit counters stay in range and match the link history
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          count_t'(credit_count_q[port][vc]) <= advertised(
          port
      ))
      else $error("output %0d VC %0d credit counter above its advertised count", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          alloc_credit_spend_setup[port][vc] |->
          (credit_count_q[port][vc] != '0) || link_rtr_credit[port][vc])
      else $error("output %0d VC %0d credit spent below zero", port, vc);

      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          count_t'(credit_count_q[port][vc]) ==
          advertised(
          port
      ) - output_outstanding_q[port][vc] - count_t'(sent[port][vc]))
      else $error("output %0d VC %0d credit counter disagrees with the links", port, vc);

      // Packets stay contiguous on every VC
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
          arrive[port][vc] |-> link_rtr_flit[port].flit.head == !input_open_q[port][vc])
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
    end
  end

endmodule
