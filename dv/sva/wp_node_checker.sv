// Node attachment checker

module wp_node_checker #(
    parameter bit HAS_CDC = 1'b1,
    parameter bit INTERFACE_HAS_CDC = 1'b1
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input wp_pkg::link_t                       node_rtr_flit,
    input logic          [wp_pkg::NUM_VCS-1:0] rtr_node_credit,
    input wp_pkg::link_t                       rtr_node_flit,
    input logic          [wp_pkg::NUM_VCS-1:0] node_rtr_credit,

    input logic          [wp_pkg::NUM_CLASSES-1:0] init_node_req_valid,
    input wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] init_node_req_flit,
    input logic          [wp_pkg::NUM_CLASSES-1:0] node_init_req_ready,
    input logic          [wp_pkg::NUM_CLASSES-1:0] node_init_rsp_valid,
    input wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] node_init_rsp_flit,
    input logic          [wp_pkg::NUM_CLASSES-1:0] init_node_rsp_ready,
    input logic          [wp_pkg::NUM_CLASSES-1:0] node_targ_req_valid,
    input wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] node_targ_req_flit,
    input logic          [wp_pkg::NUM_CLASSES-1:0] targ_node_req_ready,
    input logic          [wp_pkg::NUM_CLASSES-1:0] targ_node_rsp_valid,
    input wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] targ_node_rsp_flit,
    input logic          [wp_pkg::NUM_CLASSES-1:0] node_targ_rsp_ready
);

  localparam int unsigned NUM_VCS = wp_pkg::NUM_VCS;
  localparam int unsigned COUNT_W = 4;

  // Stop when the interface checkers were given the other build
  initial begin
    if (HAS_CDC != INTERFACE_HAS_CDC) begin
      $fatal(1, "interface checkers built for HAS_CDC %0d in a node with HAS_CDC %0d",
             INTERFACE_HAS_CDC, HAS_CDC);
    end
  end

  logic [NUM_VCS-1:0][COUNT_W-1:0] inject_credit_q;
  logic [NUM_VCS-1:0][COUNT_W-1:0] eject_unreturned_q;
  logic [NUM_VCS-1:0] inject_open_q;
  logic [NUM_VCS-1:0] eject_open_q;
  logic [NUM_VCS-1:0] inject_valid;
  logic [NUM_VCS-1:0] eject_valid;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    assign inject_valid[vc] = node_rtr_flit.valid && (node_rtr_flit.flit.vc == wp_pkg::vc_t'(vc));
    assign eject_valid[vc]  = rtr_node_flit.valid && (rtr_node_flit.flit.vc == wp_pkg::vc_t'(vc));

    // Track credits of the router's local input from the link alone
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        inject_credit_q[vc] <= COUNT_W'(wp_pkg::VC_DEPTH);
      end else begin
        inject_credit_q[vc] <= inject_credit_q[vc] + COUNT_W'(rtr_node_credit[vc])
            - COUNT_W'(inject_valid[vc]);
      end
    end

    // Track ejection flits whose credit has not come back
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        eject_unreturned_q[vc] <= '0;
      end else begin
        eject_unreturned_q[vc] <= eject_unreturned_q[vc] + COUNT_W'(eject_valid[vc])
            - COUNT_W'(node_rtr_credit[vc]);
      end
    end

    // Track open packets on both directions of the local link
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        inject_open_q[vc] <= 1'b0;
        eject_open_q[vc]  <= 1'b0;
      end else begin
        if (inject_valid[vc]) begin
          inject_open_q[vc] <= !node_rtr_flit.flit.tail;
        end
        if (eject_valid[vc]) begin
          eject_open_q[vc] <= !rtr_node_flit.flit.tail;
        end
      end
    end

    a_inject_with_credit :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        inject_valid[vc] |-> inject_credit_q[vc] != '0)
    else $error("node injected on VC %0d without a credit", vc);

    a_inject_credit_range :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        inject_credit_q[vc] <= COUNT_W'(wp_pkg::VC_DEPTH))
    else $error("local credits of VC %0d exceed the buffer depth", vc);

    a_eject_not_full :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        eject_valid[vc] |->
        (eject_unreturned_q[vc] - COUNT_W'(node_rtr_credit[vc])) < COUNT_W'(wp_pkg::EJECT_DEPTH))
    else $error("ejection FIFO of VC %0d written while full", vc);

    a_eject_credit_range :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        node_rtr_credit[vc] |-> eject_unreturned_q[vc] != '0)
    else $error("ejection credit of VC %0d returned without a flit", vc);

    a_inject_contiguous :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        inject_valid[vc] |-> node_rtr_flit.flit.head == !inject_open_q[vc])
    else $error("packets interleaved on injected VC %0d", vc);

    a_eject_contiguous :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        eject_valid[vc] |-> rtr_node_flit.flit.head == !eject_open_q[vc])
    else $error("packets interleaved on ejected VC %0d", vc);
  end

  // Flit streams hold valid and data until ready
  for (genvar tclass = 0; tclass < wp_pkg::NUM_CLASSES; tclass++) begin : g_class
    a_init_req_stable :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        init_node_req_valid[tclass] && !node_init_req_ready[tclass] |=>
        init_node_req_valid[tclass] && $stable(
        init_node_req_flit[tclass]
    ));

    a_targ_rsp_stable :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        targ_node_rsp_valid[tclass] && !node_targ_rsp_ready[tclass] |=>
        targ_node_rsp_valid[tclass] && $stable(
        targ_node_rsp_flit[tclass]
    ));

    a_init_rsp_stable :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        node_init_rsp_valid[tclass] && !init_node_rsp_ready[tclass] |=>
        node_init_rsp_valid[tclass] && $stable(
        node_init_rsp_flit[tclass]
    ));

    a_targ_req_stable :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        node_targ_req_valid[tclass] && !targ_node_req_ready[tclass] |=>
        node_targ_req_valid[tclass] && $stable(
        node_targ_req_flit[tclass]
    ));

    a_init_req_class :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        init_node_req_valid[tclass] |->
        init_node_req_flit[tclass].vc == wp_pkg::vc_of(
        wp_pkg::traffic_class_e'(tclass), wp_pkg::MSG_REQUEST
    ));

    a_targ_rsp_class :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        targ_node_rsp_valid[tclass] |->
        targ_node_rsp_flit[tclass].vc == wp_pkg::vc_of(
        wp_pkg::traffic_class_e'(tclass), wp_pkg::MSG_RESPONSE
    ));
  end

endmodule
