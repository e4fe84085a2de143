// Five-port mesh router

module wp_router
  import wp_pkg::*;
#(
    parameter int unsigned MESH_X    = 6,
    parameter int unsigned MESH_Y    = 6,
    parameter int unsigned NODE_ID   = 0,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                  clk_noc,
    input  logic                                  rst_noc_n,
    input  rtr_cfg_t                              regs_rtr_cfg,
    input  link_t    [NUM_PORTS-1:0]              link_rtr_flit,
    output logic     [NUM_PORTS-1:0][NUM_VCS-1:0] rtr_link_credit,
    output link_t    [NUM_PORTS-1:0]              rtr_link_flit,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0] link_rtr_credit
);

  localparam coord_t ROUTER_X = coord_t'(NODE_ID % MESH_X);
  localparam coord_t ROUTER_Y = coord_t'(NODE_ID / MESH_X);

  // Setup stage
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_alloc_valid_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_alloc_head_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] input_alloc_tail_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] input_alloc_route_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][URGENCY_W-1:0] input_alloc_urgency_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_alloc_avail_setup;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_credit_spend_setup;

  // Traversal stage
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_input_grant_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] alloc_xbar_select_q;
  flit_t [NUM_PORTS-1:0] input_xbar_flit_trav;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input
    wp_router_input #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y)
    ) u_input (
        .clk_noc                  (clk_noc),
        .rst_noc_n                (rst_noc_n),
        .router_x                 (ROUTER_X),
        .router_y                 (ROUTER_Y),
        .link_input_flit          (link_rtr_flit[port]),
        .alloc_input_grant_q      (alloc_input_grant_q[port]),
        .input_alloc_valid_setup  (input_alloc_valid_setup[port]),
        .input_alloc_head_setup   (input_alloc_head_setup[port]),
        .input_alloc_tail_setup   (input_alloc_tail_setup[port]),
        .input_alloc_route_setup  (input_alloc_route_setup[port]),
        .input_alloc_urgency_setup(input_alloc_urgency_setup[port]),
        .input_xbar_flit_trav     (input_xbar_flit_trav[port])
    );
  end

  wp_router_alloc u_alloc (
      .clk_noc                  (clk_noc),
      .rst_noc_n                (rst_noc_n),
      .regs_rtr_cfg             (regs_rtr_cfg),
      .input_alloc_valid_setup  (input_alloc_valid_setup),
      .input_alloc_head_setup   (input_alloc_head_setup),
      .input_alloc_tail_setup   (input_alloc_tail_setup),
      .input_alloc_route_setup  (input_alloc_route_setup),
      .input_alloc_urgency_setup(input_alloc_urgency_setup),
      .credit_alloc_avail_setup (credit_alloc_avail_setup),
      .alloc_credit_spend_setup (alloc_credit_spend_setup),
      .alloc_input_grant_q      (alloc_input_grant_q),
      .alloc_xbar_select_q      (alloc_xbar_select_q)
  );

  wp_router_credit #(
      .HOP_LIMIT(HOP_LIMIT)
  ) u_credit (
      .clk_noc                 (clk_noc),
      .rst_noc_n               (rst_noc_n),
      .link_rtr_credit         (link_rtr_credit),
      .alloc_credit_spend_setup(alloc_credit_spend_setup),
      .alloc_input_grant_q     (alloc_input_grant_q),
      .credit_alloc_avail_setup(credit_alloc_avail_setup),
      .rtr_link_credit         (rtr_link_credit)
  );

  wp_router_xbar u_xbar (
      .input_xbar_flit_trav(input_xbar_flit_trav),
      .alloc_xbar_select_q (alloc_xbar_select_q),
      .rtr_link_flit       (rtr_link_flit)
  );

endmodule
