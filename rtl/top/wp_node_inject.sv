// Node injection arbiter

module wp_node_inject (
    input logic clk_noc,
    input logic rst_noc_n,

    input  logic          [wp_pkg::NUM_CLASSES-1:0] init_node_req_valid,
    input  wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] init_node_req_flit,
    output logic          [wp_pkg::NUM_CLASSES-1:0] node_init_req_ready,

    input  logic          [wp_pkg::NUM_CLASSES-1:0] targ_node_rsp_valid,
    input  wp_pkg::flit_t [wp_pkg::NUM_CLASSES-1:0] targ_node_rsp_flit,
    output logic          [wp_pkg::NUM_CLASSES-1:0] node_targ_rsp_ready,

    output wp_pkg::link_t                       node_rtr_flit,
    input  logic          [wp_pkg::NUM_VCS-1:0] rtr_node_credit
);

  localparam int unsigned NUM_VCS = wp_pkg::NUM_VCS;
  localparam int unsigned CREDIT_W = wp_pkg::CREDIT_W;

  logic [NUM_VCS-1:0] stream_valid;
  wp_pkg::flit_t [NUM_VCS-1:0] stream_flit;
  logic [NUM_VCS-1:0] stream_ready;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_count_q;
  logic [NUM_VCS-1:0] credit_available;
  logic [NUM_VCS-1:0] inject_request;
  logic [NUM_VCS-1:0] inject_grant;
  wp_pkg::flit_t inject_flit;
  logic node_rtr_valid_q;
  wp_pkg::flit_t node_rtr_flit_q;

  // Gather the four streams in VC order
  for (genvar tclass = 0; tclass < wp_pkg::NUM_CLASSES; tclass++) begin : g_class
    localparam wp_pkg::vc_t REQ_VC = wp_pkg::vc_of(
        wp_pkg::traffic_class_e'(tclass), wp_pkg::MSG_REQUEST
    );
    localparam wp_pkg::vc_t RSP_VC = wp_pkg::vc_of(
        wp_pkg::traffic_class_e'(tclass), wp_pkg::MSG_RESPONSE
    );

    assign stream_valid[REQ_VC] = init_node_req_valid[tclass];
    assign stream_flit[REQ_VC] = init_node_req_flit[tclass];
    assign node_init_req_ready[tclass] = stream_ready[REQ_VC];

    assign stream_valid[RSP_VC] = targ_node_rsp_valid[tclass];
    assign stream_flit[RSP_VC] = targ_node_rsp_flit[tclass];
    assign node_targ_rsp_ready[tclass] = stream_ready[RSP_VC];
  end

  // Offer only streams whose VC has a credit, counting a credit in the cycle it returns
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    assign credit_available[vc] = (credit_count_q[vc] != '0) || rtr_node_credit[vc];
    assign inject_request[vc]   = stream_valid[vc] && credit_available[vc];

    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        credit_count_q[vc] <= CREDIT_W'(wp_pkg::VC_DEPTH);
      end else if (inject_grant[vc] != rtr_node_credit[vc]) begin
        credit_count_q[vc] <= inject_grant[vc] ? credit_count_q[vc] - 1'b1
                                               : credit_count_q[vc] + 1'b1;
      end
    end
  end

  wp_rr_arbiter #(
      .NUM_REQ(NUM_VCS)
  ) u_arbiter (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (inject_request),
      .advance(1'b1),
      .grant  (inject_grant)
  );

  assign stream_ready = inject_grant;

  // Select the winner and stamp its VC
  always_comb begin
    inject_flit = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      if (inject_grant[vc]) begin
        inject_flit = stream_flit[vc];
        inject_flit.vc = wp_pkg::vc_t'(vc);
      end
    end
  end

  // Register the local link
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      node_rtr_valid_q <= 1'b0;
    end else begin
      node_rtr_valid_q <= (inject_grant != '0);
    end
  end

  always_ff @(posedge clk_noc) begin
    if (inject_grant != '0) begin
      node_rtr_flit_q <= inject_flit;
    end
  end

  assign node_rtr_flit.valid = node_rtr_valid_q;
  assign node_rtr_flit.flit  = node_rtr_flit_q;

endmodule
