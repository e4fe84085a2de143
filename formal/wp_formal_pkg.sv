// Formal environment definitions

package wp_formal_pkg;
  import wp_pkg::*;

  // Watch tag in the side field of a head and the same bits of a data flit
  localparam int unsigned WATCH_BIT = 243;
  localparam int unsigned INDEX_LSB = 240;
  localparam int unsigned INDEX_W = 3;

  typedef logic [INDEX_W-1:0] index_t;

  // Aging thresholds of the proofs, small to keep the head-of-line depth short
  localparam logic [AGING_W-1:0] THRESHOLD_LATENCY = AGING_W'(2);
  localparam logic [AGING_W-1:0] THRESHOLD_BULK = AGING_W'(3);

  // Losses allowed beyond the threshold: one per input VC of the router
  localparam int unsigned HOL_ROTATION = NUM_PORTS * NUM_VCS;

  function automatic logic flit_watched(logic [FLIT_DATA_W-1:0] payload);
    return payload[WATCH_BIT];
  endfunction

  function automatic index_t flit_index(logic [FLIT_DATA_W-1:0] payload);
    return payload[INDEX_LSB+:INDEX_W];
  endfunction

  // Reference XY route from one node to a destination
  function automatic port_e xy_route(int unsigned mesh_x, int unsigned node, node_t dst);
    int unsigned here_x;
    int unsigned here_y;
    int unsigned dst_x;
    int unsigned dst_y;
    here_x = node % mesh_x;
    here_y = node / mesh_x;
    dst_x  = int'(dst) % mesh_x;
    dst_y  = int'(dst) / mesh_x;
    if (dst_x > here_x) return PORT_EAST;
    if (dst_x < here_x) return PORT_WEST;
    if (dst_y > here_y) return PORT_NORTH;
    if (dst_y < here_y) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  // Whether a router port faces a neighbour or the node
  function automatic bit port_exists(int unsigned mesh_x, int unsigned mesh_y, int unsigned node,
                                     int unsigned port);
    int unsigned here_x;
    int unsigned here_y;
    here_x = node % mesh_x;
    here_y = node / mesh_x;
    case (port_e'(port))
      PORT_NORTH: return here_y + 1 < mesh_y;
      PORT_EAST:  return here_x + 1 < mesh_x;
      PORT_SOUTH: return here_y > 0;
      PORT_WEST:  return here_x > 0;
      default:    return 1'b1;
    endcase
  endfunction

endpackage
