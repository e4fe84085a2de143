// Router crossbar

module wp_router_xbar
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  flit_t [NUM_PORTS-1:0]                input_xbar_flit_trav,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] alloc_xbar_select_q,
    input  link_t [ NUM_DIRS-1:0]                link_rtr_flit,
    input  logic  [ NUM_DIRS-1:0]                bypass_xbar_select_q,
    output link_t [NUM_PORTS-1:0]                rtr_link_flit
);

  link_t [NUM_PORTS-1:0] switch_flit;

  // Select one input per output with an AND-OR tree over the paths XY routing can take
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      switch_flit[out].valid = (alloc_xbar_select_q[out] != '0);
      switch_flit[out].flit  = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (xy_path(out, port)) begin
          switch_flit[out].flit = switch_flit[out].flit |
              (input_xbar_flit_trav[port] & {$bits(flit_t) {alloc_xbar_select_q[out][port]}});
        end
      end
    end
  end

  if (HOP_LIMIT > 1) begin : gen_bypass_mux
    // Pass the opposite input link straight through where bypass was registered
    always_comb begin
      rtr_link_flit = switch_flit;
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        if (bypass_xbar_select_q[dir]) begin
          rtr_link_flit[dir] = link_rtr_flit[(dir+2)%NUM_DIRS];
        end
      end
    end
  end else begin : gen_no_bypass_mux
    logic bypass_unused;

    assign rtr_link_flit = switch_flit;
    assign bypass_unused = ^{link_rtr_flit, bypass_xbar_select_q};
  end

endmodule
