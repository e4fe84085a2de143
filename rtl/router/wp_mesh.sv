// Router mesh

module wp_mesh
  import wp_pkg::*;
#(
    parameter int unsigned MESH_X = 6,
    parameter int unsigned MESH_Y = 6,
    parameter node_table_t NODE_TABLE = default_node_table(MESH_X, MESH_Y, 1'b0),
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT,
    localparam int unsigned NUM_NODES = MESH_X * MESH_Y
) (
    input  logic                                  clk_noc,
    input  logic                                  rst_noc_n,
    input  rtr_cfg_t                              regs_rtr_cfg,
    input  link_t    [NUM_NODES-1:0]              node_rtr_flit,
    output logic     [NUM_NODES-1:0][NUM_VCS-1:0] rtr_node_credit,
    output link_t    [NUM_NODES-1:0]              rtr_node_flit,
    input  logic     [NUM_NODES-1:0][NUM_VCS-1:0] node_rtr_credit
);

  typedef logic [NUM_PORTS-1:0][NUM_VCS-1:0] port_credit_t;

  link_t [NUM_NODES-1:0][NUM_PORTS-1:0] router_in_flit;
  link_t [NUM_NODES-1:0][NUM_PORTS-1:0] router_out_flit;
  port_credit_t [NUM_NODES-1:0] router_in_credit;
  port_credit_t [NUM_NODES-1:0] router_out_credit;

  // Reject a mesh or node table that does not fit together
  if (NUM_NODES > MAX_NODES) begin : gen_size_check
    $error("mesh of %0d nodes exceeds %0d", NUM_NODES, MAX_NODES);
  end

  for (genvar node = NUM_NODES; node < MAX_NODES; node++) begin : gen_table_check
    if (NODE_TABLE[node] != KIND_NONE) begin : gen_outside
      $error("node table names node %0d outside the mesh", node);
    end
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : gen_node
    localparam int unsigned X = node % MESH_X;
    localparam int unsigned Y = node / MESH_X;

    wp_router #(
        .MESH_X   (MESH_X),
        .MESH_Y   (MESH_Y),
        .NODE_ID  (node),
        .HOP_LIMIT(HOP_LIMIT)
    ) u_router (
        .clk_noc        (clk_noc),
        .rst_noc_n      (rst_noc_n),
        .regs_rtr_cfg   (regs_rtr_cfg),
        .link_rtr_flit  (router_in_flit[node]),
        .rtr_link_credit(router_out_credit[node]),
        .rtr_link_flit  (router_out_flit[node]),
        .link_rtr_credit(router_in_credit[node])
    );

    // Attach the local port
    assign router_in_flit[node][PORT_LOCAL] = node_rtr_flit[node];
    assign router_in_credit[node][PORT_LOCAL] = node_rtr_credit[node];
    assign rtr_node_flit[node] = router_out_flit[node][PORT_LOCAL];
    assign rtr_node_credit[node] = router_out_credit[node][PORT_LOCAL];

    // Link to the north neighbour or tie off the edge
    if (Y + 1 < MESH_Y) begin : gen_north
      assign router_in_flit[node][PORT_NORTH]   = router_out_flit[node+MESH_X][PORT_SOUTH];
      assign router_in_credit[node][PORT_NORTH] = router_out_credit[node+MESH_X][PORT_SOUTH];
    end else begin : gen_north_edge
      logic flit_unused;
      logic credit_unused;
      assign router_in_flit[node][PORT_NORTH] = '0;
      assign router_in_credit[node][PORT_NORTH] = '0;
      assign flit_unused = ^router_out_flit[node][PORT_NORTH];
      assign credit_unused = ^router_out_credit[node][PORT_NORTH];
    end

    // Link to the south neighbour or tie off the edge
    if (Y > 0) begin : gen_south
      assign router_in_flit[node][PORT_SOUTH]   = router_out_flit[node-MESH_X][PORT_NORTH];
      assign router_in_credit[node][PORT_SOUTH] = router_out_credit[node-MESH_X][PORT_NORTH];
    end else begin : gen_south_edge
      logic flit_unused;
      logic credit_unused;
      assign router_in_flit[node][PORT_SOUTH] = '0;
      assign router_in_credit[node][PORT_SOUTH] = '0;
      assign flit_unused = ^router_out_flit[node][PORT_SOUTH];
      assign credit_unused = ^router_out_credit[node][PORT_SOUTH];
    end

    // Link to the east neighbour or tie off the edge
    if (X + 1 < MESH_X) begin : gen_east
      assign router_in_flit[node][PORT_EAST]   = router_out_flit[node+1][PORT_WEST];
      assign router_in_credit[node][PORT_EAST] = router_out_credit[node+1][PORT_WEST];
    end else begin : gen_east_edge
      logic flit_unused;
      logic credit_unused;
      assign router_in_flit[node][PORT_EAST] = '0;
      assign router_in_credit[node][PORT_EAST] = '0;
      assign flit_unused = ^router_out_flit[node][PORT_EAST];
      assign credit_unused = ^router_out_credit[node][PORT_EAST];
    end

    // Link to the west neighbour or tie off the edge
    if (X > 0) begin : gen_west
      assign router_in_flit[node][PORT_WEST]   = router_out_flit[node-1][PORT_EAST];
      assign router_in_credit[node][PORT_WEST] = router_out_credit[node-1][PORT_EAST];
    end else begin : gen_west_edge
      logic flit_unused;
      logic credit_unused;
      assign router_in_flit[node][PORT_WEST] = '0;
      assign router_in_credit[node][PORT_WEST] = '0;
      assign flit_unused = ^router_out_flit[node][PORT_WEST];
      assign credit_unused = ^router_out_credit[node][PORT_WEST];
    end
  end

endmodule
