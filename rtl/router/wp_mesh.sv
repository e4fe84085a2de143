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
  typedef logic [NUM_DIRS-1:0][NUM_VCS-1:0] dir_token_t;
  typedef ssr_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] dir_ssr_in_t;
  typedef hint_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] dir_hint_in_t;

  // Column of the router that lies distance hops away in direction dir, or -1 off the mesh
  function automatic int neighbour(int x, int y, int dir, int distance);
    int nx;
    int ny;
    nx = x;
    ny = y;
    case (dir)
      int'(PORT_NORTH): ny = y + distance;
      int'(PORT_EAST):  nx = x + distance;
      int'(PORT_SOUTH): ny = y - distance;
      default:          nx = x - distance;
    endcase
    if (nx < 0 || ny < 0 || nx >= int'(MESH_X) || ny >= int'(MESH_Y)) return -1;
    return ny * int'(MESH_X) + nx;
  endfunction

  link_t [NUM_NODES-1:0][NUM_PORTS-1:0] router_in_flit;
  link_t [NUM_NODES-1:0][NUM_PORTS-1:0] router_out_flit;
  port_credit_t [NUM_NODES-1:0] router_in_credit;
  port_credit_t [NUM_NODES-1:0] router_out_credit;
  ssr_t [NUM_NODES-1:0][NUM_DIRS-1:0] router_out_ssr;
  dir_ssr_in_t [NUM_NODES-1:0] router_in_ssr;
  dir_token_t [NUM_NODES-1:0] router_out_token;
  dir_token_t [NUM_NODES-1:0] router_in_token;
  hint_t [NUM_NODES-1:0][NUM_DIRS-1:0] router_out_hint;
  dir_hint_in_t [NUM_NODES-1:0] router_in_hint;

  // Reject a mesh or node table that does not fit together
  if (NUM_NODES > MAX_NODES) begin : gen_size_check
    $error("mesh of %0d nodes exceeds %0d", NUM_NODES, MAX_NODES);
  end

  for (genvar node = NUM_NODES; node < MAX_NODES; node++) begin : gen_table_check
    if (NODE_TABLE[node] != KIND_NONE) begin : gen_outside
      $error("node table names node %0d outside the mesh", node);
    end
  end

  // Routers without bypass drive no setup requests or hints
  if (HOP_LIMIT == 1) begin : gen_no_requests
    logic requests_unused;
    assign requests_unused = ^{router_out_ssr, router_out_hint};
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : gen_node
    localparam int X = node % MESH_X;
    localparam int Y = node / MESH_X;

    wp_router #(
        .MESH_X   (MESH_X),
        .MESH_Y   (MESH_Y),
        .HOP_LIMIT(HOP_LIMIT)
    ) u_router (
        .clk_noc        (clk_noc),
        .rst_noc_n      (rst_noc_n),
        .router_x       (coord_t'(X)),
        .router_y       (coord_t'(Y)),
        .regs_rtr_cfg   (regs_rtr_cfg),
        .link_rtr_flit  (router_in_flit[node]),
        .rtr_link_credit(router_out_credit[node]),
        .rtr_link_flit  (router_out_flit[node]),
        .link_rtr_credit(router_in_credit[node]),
        .rtr_link_ssr   (router_out_ssr[node]),
        .link_rtr_ssr   (router_in_ssr[node]),
        .rtr_link_token (router_out_token[node]),
        .link_rtr_token (router_in_token[node]),
        .rtr_link_hint  (router_out_hint[node]),
        .link_rtr_hint  (router_in_hint[node])
    );

    // Attach the local port
    assign router_in_flit[node][PORT_LOCAL] = node_rtr_flit[node];
    assign router_in_credit[node][PORT_LOCAL] = node_rtr_credit[node];
    assign rtr_node_flit[node] = router_out_flit[node][PORT_LOCAL];
    assign rtr_node_credit[node] = router_out_credit[node][PORT_LOCAL];

    for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : gen_dir
      localparam int unsigned OPPOSITE = (dir + 2) % NUM_DIRS;
      localparam int NEXT = neighbour(X, Y, dir, 1);

      // Link to the neighbour in this direction or tie off the edge
      if (NEXT >= 0) begin : gen_link
        assign router_in_flit[node][dir]   = router_out_flit[NEXT][OPPOSITE];
        assign router_in_credit[node][dir] = router_out_credit[NEXT][OPPOSITE];
        assign router_in_token[node][dir]  = router_out_token[NEXT][OPPOSITE];
      end else begin : gen_edge
        logic edge_unused;
        assign router_in_flit[node][dir] = '0;
        assign router_in_credit[node][dir] = '0;
        assign router_in_token[node][dir] = '0;
        assign edge_unused = ^{
            router_out_flit[node][dir],
            router_out_credit[node][dir],
            router_out_token[node][dir],
            router_out_ssr[node][dir],
            router_out_hint[node][dir]
        };
      end

      // Setup requests and hints from the routers upstream in this direction, none without bypass
      for (genvar distance = 1; distance <= HOP_LIMIT; distance++) begin : gen_reach
        localparam int UPSTREAM = neighbour(X, Y, dir, distance);

        if (HOP_LIMIT > 1 && UPSTREAM >= 0) begin : gen_wire
          assign router_in_ssr[node][dir][distance-1]  = router_out_ssr[UPSTREAM][OPPOSITE];
          assign router_in_hint[node][dir][distance-1] = router_out_hint[UPSTREAM][OPPOSITE];
        end else begin : gen_tie
          assign router_in_ssr[node][dir][distance-1]  = '0;
          assign router_in_hint[node][dir][distance-1] = '0;
        end
      end
    end
  end

endmodule
