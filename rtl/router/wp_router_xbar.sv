// Router crossbar

module wp_router_xbar
  import wp_pkg::*;
(
    input  flit_t [NUM_PORTS-1:0]                input_xbar_flit_trav,
    input  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] alloc_xbar_select_q,
    output link_t [NUM_PORTS-1:0]                rtr_link_flit
);

  // Select one input per output with an AND-OR tree
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      rtr_link_flit[out].valid = (alloc_xbar_select_q[out] != '0);
      rtr_link_flit[out].flit  = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        rtr_link_flit[out].flit = rtr_link_flit[out].flit |
            (input_xbar_flit_trav[port] & {$bits(flit_t) {alloc_xbar_select_q[out][port]}});
      end
    end
  end

endmodule
