// Router crossbar and link drivers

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
  link_t [ NUM_DIRS-1:0] drive_flit;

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
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        drive_flit[dir] = bypass_xbar_select_q[dir] ? link_rtr_flit[(dir+2)%NUM_DIRS] :
            switch_flit[dir];
      end
    end
  end else begin : gen_no_bypass_mux
    logic bypass_unused;

    assign drive_flit = switch_flit[NUM_DIRS-1:0];
    assign bypass_unused = ^{link_rtr_flit, bypass_xbar_select_q};
  end

  // Drive each mesh link from its own buffer. The bypass multiplexer feeds nothing else, so a
  // passing flit sees one gate and the buffer between the two links.
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : gen_link
    wp_link_buf #(
        .WIDTH($bits(link_t))
    ) u_link_buf (
        .data         (drive_flit[dir]),
        .data_buffered(rtr_link_flit[dir])
    );
  end

  // Leave the short node link unbuffered
  assign rtr_link_flit[PORT_LOCAL] = switch_flit[PORT_LOCAL];

endmodule
