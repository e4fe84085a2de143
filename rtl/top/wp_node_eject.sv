// Node ejection buffers

module wp_node_eject (
    input logic clk_noc,
    input logic rst_noc_n,

    input  wp_pkg::link_t                       rtr_node_flit,
    output logic          [wp_pkg::NUM_VCS-1:0] node_rtr_credit,

    output logic          [wp_pkg::NUM_CLASSES-1:0] node_targ_req_valid,
    output wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] node_targ_req_flit,
    input  logic          [wp_pkg::NUM_CLASSES-1:0] targ_node_req_ready,

    output logic          [wp_pkg::NUM_CLASSES-1:0] node_init_rsp_valid,
    output wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] node_init_rsp_flit,
    input  logic          [wp_pkg::NUM_CLASSES-1:0] init_node_rsp_ready
);

  localparam int unsigned NUM_VCS = wp_pkg::NUM_VCS;
  localparam int unsigned COUNT_W = $clog2(wp_pkg::EJECT_DEPTH + 1);

  logic [NUM_VCS-1:0] eject_push_valid;
  logic [NUM_VCS-1:0] eject_push_ready_unused;
  logic [NUM_VCS-1:0] eject_pop_valid;
  logic [NUM_VCS-1:0] eject_pop_ready;
  wp_pkg::flit_t [NUM_VCS-1:0] eject_pop_flit;
  logic [NUM_VCS-1:0][COUNT_W-1:0] eject_count_unused;
  logic [NUM_VCS-1:0] node_rtr_credit_q;

  // One FIFO per VC; the router holds EJECT_DEPTH credits for each. The head of each FIFO is a
  // register, so the valid and flit outputs leave from flops rather than the read multiplexer.
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    assign eject_push_valid[vc] = rtr_node_flit.valid && (rtr_node_flit.flit.vc == wp_pkg::vc_t'(vc));

    wp_fifo_head #(
        .data_t(wp_pkg::flit_t),
        .DEPTH (wp_pkg::EJECT_DEPTH)
    ) u_fifo (
        .clk       (clk_noc),
        .rst_n     (rst_noc_n),
        .flush     (1'b0),
        .push_valid(eject_push_valid[vc]),
        .push_ready(eject_push_ready_unused[vc]),
        .push_data (rtr_node_flit.flit),
        .pop_valid (eject_pop_valid[vc]),
        .pop_ready (eject_pop_ready[vc]),
        .pop_data  (eject_pop_flit[vc]),
        .count     (eject_count_unused[vc])
    );
  end

  // Split by message class: requests to the target, responses to the initiator
  for (genvar tclass = 0; tclass < wp_pkg::NUM_CLASSES; tclass++) begin : g_class
    localparam wp_pkg::vc_t REQ_VC = wp_pkg::vc_of(
        wp_pkg::traffic_class_e'(tclass), wp_pkg::MSG_REQUEST
    );
    localparam wp_pkg::vc_t RSP_VC = wp_pkg::vc_of(
        wp_pkg::traffic_class_e'(tclass), wp_pkg::MSG_RESPONSE
    );

    assign node_targ_req_valid[tclass] = eject_pop_valid[REQ_VC];
    assign node_targ_req_flit[tclass] = eject_pop_flit[REQ_VC];
    assign eject_pop_ready[REQ_VC] = targ_node_req_ready[tclass];

    assign node_init_rsp_valid[tclass] = eject_pop_valid[RSP_VC];
    assign node_init_rsp_flit[tclass] = eject_pop_flit[RSP_VC];
    assign eject_pop_ready[RSP_VC] = init_node_rsp_ready[tclass];
  end

  // Return one credit per popped flit
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      node_rtr_credit_q <= '0;
    end else begin
      node_rtr_credit_q <= eject_pop_valid & eject_pop_ready;
    end
  end

  assign node_rtr_credit = node_rtr_credit_q;

endmodule
