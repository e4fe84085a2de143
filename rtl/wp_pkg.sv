// Woodpecker-NoC shared definitions

package wp_pkg;

  // Mesh geometry
  localparam int unsigned MAX_MESH_X = 6;
  localparam int unsigned MAX_MESH_Y = 6;
  localparam int unsigned MAX_NODES = MAX_MESH_X * MAX_MESH_Y;
  localparam int unsigned NODE_W = 6;
  localparam int unsigned COORD_W = 3;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [COORD_W-1:0] coord_t;

  // Router ports
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned NUM_DIRS = 4;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_NORTH = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_SOUTH = 3'd2,
    PORT_WEST  = 3'd3,
    PORT_LOCAL = 3'd4
  } port_e;

  // Hop limits and buffer depths
  localparam int unsigned MAX_HOP_LIMIT = 4;
  localparam int unsigned HOPS_W = 3;
  localparam int unsigned VC_DEPTH = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned EJECT_DEPTH = 4;

  // Virtual channels and classes
  localparam int unsigned NUM_VCS = 4;
  localparam int unsigned VC_W = 2;
  localparam int unsigned NUM_CLASSES = 2;

  typedef logic [VC_W-1:0] vc_t;

  typedef enum logic {
    CLASS_LATENCY = 1'b0,
    CLASS_BULK    = 1'b1
  } traffic_class_e;

  typedef enum logic {
    MSG_REQUEST  = 1'b0,
    MSG_RESPONSE = 1'b1
  } msg_class_e;

  localparam vc_t VC_LAT_REQ = 2'd0;
  localparam vc_t VC_LAT_RSP = 2'd1;
  localparam vc_t VC_BULK_REQ = 2'd2;
  localparam vc_t VC_BULK_RSP = 2'd3;

  function automatic vc_t vc_of(traffic_class_e tclass, msg_class_e mclass);
    return {tclass, mclass};
  endfunction

  function automatic traffic_class_e class_of_vc(vc_t vc);
    return traffic_class_e'(vc[1]);
  endfunction

  // Credits a sender starts with for one VC of a receiving input
  function automatic int unsigned mesh_credits(int unsigned hop_limit);
    return (hop_limit > 1) ? VC_DEPTH - 1 : VC_DEPTH;
  endfunction

  // Round-robin arbitration. The widest arbiters pick among 64 read entries, in
  // the reorder buffer and in the target interface of an HBM port.
  localparam int unsigned MAX_PICK_REQ = 64;

  typedef logic [MAX_PICK_REQ-1:0] pick_req_t;

  // Take the first request at or above the pointer, else the first overall. A
  // narrower arbiter zero-extends both vectors and keeps the low bits of the
  // pick, which leaves its result unchanged.
  function automatic pick_req_t round_robin_pick(pick_req_t requests, pick_req_t pointer);
    pick_req_t masked;
    pick_req_t pick;
    masked = requests & ~(pointer - 1'b1);
    if (masked != '0) begin
      pick = masked & (~masked + 1'b1);
    end else begin
      pick = requests & (~requests + 1'b1);
    end
    return pick;
  endfunction

  // Flits and links
  localparam int unsigned FLIT_DATA_W = 256;
  localparam int unsigned FLIT_BYTES = FLIT_DATA_W / 8;
  localparam int unsigned FLIT_WORDS = FLIT_BYTES / 4;
  localparam int unsigned MAX_DATA_FLITS = 4;
  localparam int unsigned CHUNK_BYTES = MAX_DATA_FLITS * FLIT_BYTES;
  localparam int unsigned CHUNK_WORDS = CHUNK_BYTES / 4;
  localparam int unsigned DATA_FLITS_W = 3;

  typedef struct packed {
    vc_t vc;
    logic head;
    logic tail;
    logic [FLIT_DATA_W-1:0] payload;
  } flit_t;

  typedef struct packed {
    logic  valid;
    flit_t flit;
  } link_t;

  typedef logic [NUM_VCS-1:0] vc_mask_t;

  // Head flit
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned INI_ID_W = 8;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned TENANT_W = 3;
  localparam int unsigned NUM_TENANTS = 8;
  localparam int unsigned URGENCY_W = 2;
  localparam int unsigned TIME_W = 16;
  localparam int unsigned SIDE_W = 128;
  localparam int unsigned BYTES_W = 8;

  typedef enum logic [1:0] {
    MSG_RD_REQ = 2'd0,
    MSG_WR_REQ = 2'd1,
    MSG_RD_RSP = 2'd2,
    MSG_WR_RSP = 2'd3
  } msg_type_e;

  // Field order puts the destination in the low bits, so route logic reads payload[NODE_W-1:0].
  typedef struct packed {
    logic [SIDE_W-1:0] side;
    logic [TIME_W-1:0] inject_time;
    logic [DATA_FLITS_W-1:0] data_flits;
    logic [3:0] qos;
    logic [2:0] prot;
    logic [3:0] cache;
    logic lock;
    logic [1:0] burst;
    logic [2:0] size;
    logic [7:0] len;
    logic [ADDR_W-1:0] addr;
    logic [INI_ID_W-1:0] axi_id;
    logic [TAG_W-1:0] tag;
    logic [TENANT_W-1:0] tenant;
    logic [URGENCY_W-1:0] urgency;
    traffic_class_e tclass;
    msg_type_e mtype;
    node_t src;
    node_t dst;
  } head_t;

  localparam int unsigned HEAD_USED_W = $bits(head_t);
  localparam int unsigned HEAD_PAD_W = FLIT_DATA_W - HEAD_USED_W;

  function automatic logic [FLIT_DATA_W-1:0] head_to_payload(head_t head);
    return {{HEAD_PAD_W{1'b0}}, head};
  endfunction

  function automatic head_t payload_to_head(logic [FLIT_DATA_W-1:0] payload);
    return head_t'(payload[HEAD_USED_W-1:0]);
  endfunction

  // Side field: write strobes by (data flit, byte lane)
  function automatic logic [FLIT_BYTES-1:0] side_strb(logic [SIDE_W-1:0] side, int unsigned flit);
    return side[flit*FLIT_BYTES+:FLIT_BYTES];
  endfunction

  // Side field: read response codes by (data flit, 4-byte word), write response code in bits 1:0
  function automatic logic [1:0] side_resp(logic [SIDE_W-1:0] side, int unsigned flit,
                                           int unsigned word);
    return side[(flit*FLIT_WORDS+word)*2+:2];
  endfunction

  // Setup request of the bypass control path
  typedef logic [HOPS_W-1:0] hops_t;
  typedef logic [URGENCY_W-1:0] urgency_t;

  typedef struct packed {
    logic valid;
    hops_t hops;
    vc_t vc;
    logic head;
    logic tail;
    logic aged;
    urgency_t urgency;
    coord_t dst_x;
    coord_t dst_y;
  } ssr_t;

  // Input to output paths that XY routing can take
  function automatic bit xy_path(int unsigned out, int unsigned in);
    case (out)
      int'(PORT_EAST): return in inside {int'(PORT_WEST), int'(PORT_LOCAL)};
      int'(PORT_WEST): return in inside {int'(PORT_EAST), int'(PORT_LOCAL)};
      int'(PORT_NORTH): return in != int'(PORT_NORTH);
      int'(PORT_SOUTH): return in != int'(PORT_SOUTH);
      default: return 1'b1;
    endcase
  endfunction

  // Latency hint with the planned-stop distance of its flit
  typedef struct packed {
    logic valid;
    hops_t hops;
  } hint_t;

  // Router: position of a flit in its input VC, counted modulo four
  localparam int unsigned POS_W = 2;

  typedef logic [POS_W-1:0] rtr_pos_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // Router: route and planned stop of a packet at one router
  typedef struct packed {
    port_mask_t route;
    hops_t hops;
    urgency_t urgency;
    coord_t dst_x;
    coord_t dst_y;
  } rtr_plan_t;

  // Router: a flit of an input VC as allocation sees it. A landing flit has
  // no injection time yet (time_known low).
  typedef struct packed {
    logic valid;
    logic head;
    logic tail;
    rtr_pos_t pos;
    logic time_known;
    logic [TIME_W-1:0] inject_time;
    rtr_plan_t plan;
  } rtr_front_t;

  // Router: the candidate of one output, with the input port one-hot
  typedef struct packed {
    logic valid;
    port_mask_t port;
    vc_t vc;
    rtr_pos_t pos;
    logic head;
    logic tail;
    logic aged;
    rtr_plan_t plan;
  } rtr_cand_t;

  // Router: XY route from (x, y) to (dst_x, dst_y) and the planned stop on it,
  // the nearest of the turn, the destination and the hop limit
  function automatic rtr_plan_t xy_plan(coord_t x, coord_t y, coord_t dst_x, coord_t dst_y,
                                        urgency_t urgency, int unsigned hop_limit);
    rtr_plan_t plan;
    coord_t distance;
    plan = '0;
    plan.urgency = urgency;
    plan.dst_x = dst_x;
    plan.dst_y = dst_y;
    distance = '0;
    if (dst_x > x) begin
      plan.route[PORT_EAST] = 1'b1;
      distance = dst_x - x;
    end else if (dst_x < x) begin
      plan.route[PORT_WEST] = 1'b1;
      distance = x - dst_x;
    end else if (dst_y > y) begin
      plan.route[PORT_NORTH] = 1'b1;
      distance = dst_y - y;
    end else if (dst_y < y) begin
      plan.route[PORT_SOUTH] = 1'b1;
      distance = y - dst_y;
    end else begin
      plan.route[PORT_LOCAL] = 1'b1;
    end
    if (32'(distance) > hop_limit) plan.hops = hops_t'(hop_limit);
    else plan.hops = hops_t'(distance);
    return plan;
  endfunction

  // Node kinds
  typedef enum logic [2:0] {
    KIND_NONE    = 3'd0,
    KIND_COMPUTE = 3'd1,
    KIND_HBM     = 3'd2,
    KIND_HOST    = 3'd3,
    KIND_PERIPH  = 3'd4
  } node_kind_e;

  typedef node_kind_e [MAX_NODES-1:0] node_table_t;

  function automatic node_table_t default_node_table(int unsigned mesh_x, int unsigned mesh_y,
                                                     bit routers_only);
    node_table_t table_out;
    int unsigned node;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      table_out[n] = KIND_NONE;
    end
    if (!routers_only) begin
      if (mesh_x == 6 && mesh_y == 6) begin
        for (int unsigned y = 0; y < 6; y++) begin
          for (int unsigned x = 0; x < 6; x++) begin
            node = y * 6 + x;
            if (x >= 1 && x <= 4) table_out[node] = KIND_COMPUTE;
            else if (y >= 1 && y <= 4) table_out[node] = KIND_HBM;
            else if (x == 0 && y == 0) table_out[node] = KIND_HOST;
            else table_out[node] = KIND_PERIPH;
          end
        end
      end else if (mesh_x == 3 && mesh_y == 3) begin
        table_out[0] = KIND_HOST;
        table_out[1] = KIND_COMPUTE;
        table_out[2] = KIND_PERIPH;
        table_out[3] = KIND_HBM;
        table_out[4] = KIND_COMPUTE;
        table_out[5] = KIND_HBM;
        table_out[6] = KIND_COMPUTE;
        table_out[7] = KIND_COMPUTE;
        table_out[8] = KIND_COMPUTE;
      end else if (mesh_x == 2 && mesh_y == 2) begin
        table_out[0] = KIND_HOST;
        table_out[1] = KIND_HBM;
        table_out[2] = KIND_COMPUTE;
        table_out[3] = KIND_PERIPH;
      end else begin
        for (int unsigned n = 0; n < mesh_x * mesh_y; n++) begin
          table_out[n] = KIND_COMPUTE;
        end
      end
    end
    return table_out;
  endfunction

  // Which network interfaces and port groups a kind has
  function automatic bit kind_has_initiator(node_kind_e kind);
    return kind inside {KIND_COMPUTE, KIND_HOST, KIND_PERIPH};
  endfunction

  function automatic bit kind_has_target(node_kind_e kind);
    return kind != KIND_NONE;
  endfunction

  function automatic bit kind_is_narrow(node_kind_e kind);
    return kind == KIND_PERIPH;
  endfunction

  // Port groups of the top level, each numbered in node order
  typedef enum int unsigned {
    GROUP_SUB_WIDE   = 0,
    GROUP_SUB_NARROW = 1,
    GROUP_MGR_WIDE   = 2,
    GROUP_MGR_NARROW = 3
  } port_group_e;

  function automatic bit kind_in_group(node_kind_e kind, port_group_e group);
    case (group)
      GROUP_SUB_WIDE:   return kind inside {KIND_COMPUTE, KIND_HOST};
      GROUP_SUB_NARROW: return kind == KIND_PERIPH;
      GROUP_MGR_WIDE:   return kind inside {KIND_COMPUTE, KIND_HBM, KIND_HOST};
      default:          return kind == KIND_PERIPH;
    endcase
  endfunction

  function automatic int unsigned group_size(node_table_t node_table, port_group_e group);
    int unsigned count = 0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      if (kind_in_group(node_table[n], group)) count++;
    end
    return count;
  endfunction

  // Index of a node within its port group
  function automatic int unsigned group_index(node_table_t node_table, port_group_e group,
                                              int unsigned node);
    int unsigned count = 0;
    for (int unsigned n = 0; n < node; n++) begin
      if (kind_in_group(node_table[n], group)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned kind_count(node_table_t node_table, node_kind_e kind);
    int unsigned count = 0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      if (node_table[n] == kind) count++;
    end
    return count;
  endfunction

  // Node of the index-th node of one kind, in node order
  function automatic int unsigned kind_node(node_table_t node_table, node_kind_e kind,
                                            int unsigned index);
    int unsigned count = 0;
    int unsigned found = 0;
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      if (node_table[n] == kind) begin
        if (count == index) found = n;
        count++;
      end
    end
    return found;
  endfunction

  // Address map
  localparam logic [ADDR_W-1:0] HBM_BASE = 40'h00_0000_0000;
  localparam int unsigned HBM_SHIFT = 33;
  localparam logic [ADDR_W-1:0] COMPUTE_BASE = 40'h40_0000_0000;
  localparam logic [ADDR_W-1:0] PERIPH_BASE = 40'h50_0000_0000;
  localparam int unsigned TILE_SHIFT = 24;
  localparam logic [ADDR_W-1:0] HOST_BASE = 40'h80_0000_0000;
  localparam int unsigned MAX_HBM = 8;
  localparam int unsigned MAX_COMPUTE = 24;
  localparam int unsigned MAX_PERIPH = 3;

  typedef logic [NODE_W-1:0] kind_nodes_t[MAX_NODES];

  typedef struct packed {
    logic  hit;
    node_t node;
  } decode_t;

  // Elaboration-time table of node numbers per kind index
  function automatic kind_nodes_t kind_node_list(node_table_t node_table, node_kind_e kind);
    kind_nodes_t list;
    for (int unsigned i = 0; i < MAX_NODES; i++) begin
      list[i] = node_t'(kind_node(node_table, kind, i));
    end
    return list;
  endfunction

  // Firewall
  localparam int unsigned NUM_REGIONS = 16;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_SHIFT;

  typedef logic [PAGE_W-1:0] page_t;

  typedef struct packed {
    logic enable;
    page_t base;
    page_t limit;
    logic [NUM_TENANTS-1:0] read_mask;
    logic [NUM_TENANTS-1:0] write_mask;
  } fw_region_t;

  typedef struct packed {
    logic enable;
    fw_region_t [NUM_REGIONS-1:0] region;
  } fw_cfg_t;

  // Per-node settings from the register block
  localparam int unsigned AGING_W = 10;
  localparam int unsigned STALL_LIMIT_W = 20;
  localparam int unsigned RATE_W = 16;
  localparam int unsigned DEPTH_W = 20;
  localparam int unsigned ESCALATE_W = 12;

  typedef enum logic {
    REG_MODE_LIMIT = 1'b0,
    REG_MODE_SOFT  = 1'b1
  } reg_mode_e;

  typedef struct packed {
    logic enable;
    reg_mode_e mode;
    logic [RATE_W-1:0] rate;
    logic [DEPTH_W-1:0] depth;
    logic [ESCALATE_W-1:0] escalate;
  } bucket_cfg_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [3:0] class_threshold;
    bucket_cfg_t [NUM_CLASSES-1:0] bucket;
  } ini_cfg_t;

  typedef struct packed {logic [NUM_CLASSES-1:0][AGING_W-1:0] aging_threshold;} rtr_cfg_t;

  typedef struct packed {logic [STALL_LIMIT_W-1:0] stall_limit;} tgt_cfg_t;

  // Events toward the register block
  typedef enum logic [2:0] {
    ERR_NONE           = 3'd0,
    ERR_DECODE_READ    = 3'd1,
    ERR_DECODE_WRITE   = 3'd2,
    ERR_FIREWALL_READ  = 3'd3,
    ERR_FIREWALL_WRITE = 3'd4
  } err_kind_e;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    logic [ADDR_W-1:0] addr;
    logic [INI_ID_W-1:0] axi_id;
    logic [TENANT_W-1:0] tenant;
  } err_event_t;

  localparam int unsigned LATENCY_W = 16;

  typedef struct packed {
    logic done;
    logic [LATENCY_W-1:0] latency;
    logic stall;
  } class_stat_t;

  typedef class_stat_t [NUM_CLASSES-1:0] ini_stat_t;

endpackage
