// Mesh testbench

module tb_mesh;
  import wp_pkg::*;

  parameter int unsigned MESH_X = 2;
  parameter int unsigned MESH_Y = 2;
  parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT;
  parameter bit ROUTERS_ONLY = 1'b0;

  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam node_table_t NODE_TABLE = default_node_table(MESH_X, MESH_Y, ROUTERS_ONLY);
  localparam bit BYPASS = HOP_LIMIT > 1;
  localparam int unsigned MESH_SLOTS = mesh_credits(HOP_LIMIT);

  // Flit serial numbers ride in the head's side field, which the routers never read
  localparam int unsigned SERIAL_LSB = 216;
  localparam int unsigned SERIAL_W = 32;

  localparam int unsigned STARVE_LIMIT = 3000;
  localparam int unsigned DRAIN_LIMIT = 10000;
  localparam int unsigned MAX_ERRORS_SHOWN = 40;
  localparam logic [AGING_W-1:0] NEVER_AGED = '1;

  typedef struct packed {
    logic [31:0] serial;
    logic [31:0] packet;
    logic [31:0] inject_cycle;
    node_t src;
    node_t dst;
    urgency_t urgency;
    flit_t flit;
  } flit_rec_t;

  // Top-ranked setup request of one link in one setup cycle
  typedef struct {
    bit valid;
    int unsigned source;
    int unsigned distance;
    ssr_t ssr;
    bit aged_over_near;
    bit local_lower;
  } top_t;

  // One flit's path in one traversal cycle
  typedef struct {
    int unsigned serial;
    int unsigned start;
    int unsigned dir;
    int unsigned length;
    int unsigned stop;
    bit cut;
  } chain_t;

  // Traffic source kept busy by a directed case
  typedef struct {
    int unsigned node;
    int unsigned vc;
    int unsigned dst_a;
    int unsigned dst_b;
    int unsigned length;
    int unsigned urgency;
    int unsigned gap;
    int unsigned idle;
  } feed_t;

  logic clk_noc;
  logic rst_noc_n;
  rtr_cfg_t regs_rtr_cfg;
  link_t [NUM_NODES-1:0] node_rtr_flit;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] rtr_node_credit;
  link_t [NUM_NODES-1:0] rtr_node_flit;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] node_rtr_credit;

  wp_mesh #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .NODE_TABLE(NODE_TABLE),
      .HOP_LIMIT(HOP_LIMIT)
  ) u_mesh (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .regs_rtr_cfg(regs_rtr_cfg),
      .node_rtr_flit(node_rtr_flit),
      .rtr_node_credit(rtr_node_credit),
      .rtr_node_flit(rtr_node_flit),
      .node_rtr_credit(node_rtr_credit)
  );

  // Router ports seen from the mesh level
  ssr_t [NUM_DIRS-1:0] probe_ssr[NUM_NODES];
  link_t [NUM_PORTS-1:0] probe_flit[NUM_NODES];
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] probe_token[NUM_NODES];
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] probe_credit[NUM_NODES];
  hint_t [NUM_DIRS-1:0] probe_hint[NUM_NODES];

  for (genvar node = 0; node < NUM_NODES; node++) begin : gen_probe
    assign probe_ssr[node]   = u_mesh.gen_node[node].u_router.rtr_link_ssr;
    assign probe_flit[node]  = u_mesh.gen_node[node].u_router.rtr_link_flit;
    assign probe_token[node] = u_mesh.gen_node[node].u_router.rtr_link_token;
    assign probe_credit[node] = u_mesh.gen_node[node].u_router.rtr_link_credit;
    assign probe_hint[node] = u_mesh.gen_node[node].u_router.rtr_link_hint;
  end

  // Clock
  initial clk_noc = 1'b0;
  always #5 clk_noc = ~clk_noc;

  // Scoreboard state
  string case_name;
  int unsigned cycle;
  int unsigned error_count;
  int unsigned serial_count;
  int unsigned packet_count;
  int unsigned delivered_count;
  int unsigned last_inject_cycle;

  flit_rec_t outstanding[int unsigned];
  flit_rec_t pending_q[NUM_NODES][NUM_VCS][$];
  int unsigned order_q[NUM_NODES][NUM_NODES][NUM_VCS][$];

  // Injection side: credits held for each router's local input
  int unsigned up_credit[NUM_NODES][NUM_VCS];
  int unsigned send_rate[NUM_NODES];
  int injected[NUM_NODES];

  // Ejection side: the node's buffer behind each router's local output
  int unsigned sink_count[NUM_NODES][NUM_VCS];
  int unsigned release_q[NUM_NODES][NUM_VCS][$];
  int unsigned last_release[NUM_NODES][NUM_VCS];
  int unsigned release_delay_max[NUM_NODES];
  bit eject_hold[NUM_NODES][NUM_VCS];
  int unsigned eject_period[NUM_NODES][NUM_VCS];
  int unsigned received[NUM_NODES][NUM_VCS];
  int unsigned eject_cycle_q[$];
  int open_packet[NUM_NODES][NUM_VCS];

  // Buffer model of every router input, rebuilt from the ports
  int unsigned buffer_q[NUM_NODES][NUM_PORTS][NUM_VCS][$];
  int where_node[int unsigned];
  int unsigned where_port[int unsigned];
  bit reserve_used[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit reserve_at_setup[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit empty_at_setup[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit refilled[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit departed[NUM_NODES][NUM_DIRS][NUM_VCS];
  int link_open[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit [MAX_NODES-1:0] head_passed[int unsigned];
  int unsigned first_length[int unsigned];
  int unsigned write_cycle[int unsigned];
  int unsigned source_write_cycle[int unsigned];
  int unsigned enter_cycle[int unsigned];
  int unsigned first_request[int unsigned];
  int unsigned depart_cycle[int unsigned];

  // Sender view of every mesh output: credits lent, landings arriving now, crossings per VC
  int unsigned credit_used[NUM_NODES][NUM_DIRS][NUM_VCS];
  int unsigned credit_returned[NUM_NODES][NUM_DIRS][NUM_VCS];
  int unsigned credit_free_prev[NUM_NODES][NUM_DIRS][NUM_VCS];
  int unsigned credit_returned_prev[NUM_NODES][NUM_DIRS][NUM_VCS];
  int credit_passer[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit cut_arriving[NUM_NODES][NUM_DIRS][NUM_VCS];
  int link_open_prev[NUM_NODES][NUM_DIRS][NUM_VCS];
  int unsigned crossings[NUM_NODES][NUM_DIRS][NUM_VCS];
  int unsigned passed_at[NUM_NODES][NUM_DIRS][NUM_VCS];
  bit claimed_passing[NUM_NODES][NUM_DIRS][NUM_VCS];

  // Setup requests and their ranking, one cycle back
  ssr_t [NUM_DIRS-1:0] ssr_prev[NUM_NODES];
  top_t top_prev[NUM_NODES][NUM_DIRS];
  int local_serial_prev[NUM_NODES][NUM_DIRS];
  bit grant_ok_now[NUM_NODES][NUM_DIRS];
  bit grant_ok_prev[NUM_NODES][NUM_DIRS];
  bit history_valid;

  // Traversal of the cycle being observed
  int link_serial[NUM_NODES][NUM_DIRS];
  int link_start[NUM_NODES][NUM_DIRS];
  chain_t chain_q[$];

  // Occurrences of the listed scenarios
  int unsigned seen_far_aged;
  int unsigned seen_far_aged_carried;
  int unsigned seen_unused_grant;
  int unsigned seen_unused_grant_turn;
  int unsigned seen_lost_upstream;
  int unsigned seen_lost_upstream_aged;
  int unsigned seen_not_promoted;
  int unsigned seen_not_promoted_turn;
  int unsigned seen_aged_stop_buffer;
  int unsigned seen_aged_stop_token;
  int unsigned seen_naive;
  int unsigned seen_cut;
  int unsigned seen_cut_last_slot;
  int unsigned seen_body_cut;
  int unsigned seen_token_unused;
  int unsigned seen_bypass_links;
  int unsigned seen_credit_taken;
  int unsigned seen_vc_taken;
  int unsigned seen_tail_outranked;
  int unsigned seen_landing_missing;
  int unsigned seen_body_turn;
  int unsigned seen_forecast_lock;
  int unsigned seen_withheld;
  int unsigned seen_withheld_passed;
  int unsigned seen_credit_setup;
  int unsigned seen_credit_setup_fallback;
  int unsigned seen_due_token_cut;
  int unsigned seen_withheld_head_setup;
  int unsigned seen_withheld_head_free;
  int unsigned seen_landed_skip;
  bit watch_landed;
  int vc_taken_by[NUM_NODES][NUM_DIRS][NUM_VCS];

  feed_t feed_q[$];
  bit trace;

  // Head-of-line watch: heads of other packets that leave on a waiting head's output VC
  bit watch_heads;
  bit stamp_time;
  int unsigned overtakes[int unsigned];
  int unsigned claims[int unsigned];
  int unsigned heads_watched;
  int unsigned most_overtakes;
  int unsigned most_claims;
  int unsigned tails_at[NUM_NODES][NUM_VCS];
  int unsigned head_inject[int unsigned];
  int unsigned delivery_limit[int unsigned];
  int unsigned latency_max;
  int unsigned stream_length_max;
  int unsigned stream_routers;

  // Victim packet of a starvation trial
  int victim_serial;
  int victim_packet;
  int victim_done;
  int unsigned victim_inject;
  int unsigned victim_base;
  int unsigned victim_ahead;
  int unsigned victim_overtakes;

  // Show the first few errors of every kind, where a kind is the message without its numbers
  int unsigned kind_count[string];

  function automatic void fail(string message);
    string kind = message;
    error_count++;
    for (int index = 0; index < kind.len(); index++) begin
      if (kind[index] >= "0" && kind[index] <= "9") kind[index] = "#";
    end
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if (kind_count[kind] <= 3 && error_count <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void report_errors();
    foreach (kind_count[kind]) begin
      $display("%s: %0d errors: %s", case_name, kind_count[kind], kind);
    end
  endfunction

  // Mesh geometry
  function automatic int neighbour(int node, int unsigned dir);
    int x;
    int y;
    if (node < 0) return -1;
    x = node % MESH_X;
    y = node / MESH_X;
    case (dir)
      PORT_NORTH: y++;
      PORT_EAST: x++;
      PORT_SOUTH: y--;
      default: x--;
    endcase
    if (x < 0 || y < 0 || x >= int'(MESH_X) || y >= int'(MESH_Y)) return -1;
    return y * MESH_X + x;
  endfunction

  function automatic int advance(int node, int unsigned dir, int unsigned steps);
    int here = node;
    for (int unsigned step = 0; step < steps; step++) here = neighbour(here, dir);
    return here;
  endfunction

  function automatic int unsigned opposite(int unsigned dir);
    return dir ^ 2;
  endfunction

  // Reference XY route: X first, then Y, local at the destination
  function automatic int unsigned xy_port(int unsigned here, int unsigned dst);
    int unsigned here_x = here % MESH_X;
    int unsigned here_y = here / MESH_X;
    int unsigned dst_x = dst % MESH_X;
    int unsigned dst_y = dst / MESH_X;
    if (dst_x > here_x) return PORT_EAST;
    if (dst_x < here_x) return PORT_WEST;
    if (dst_y > here_y) return PORT_NORTH;
    if (dst_y < here_y) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  // Distance to the planned stop: hop limit, turn or destination
  function automatic int unsigned planned_hops(int unsigned node, int unsigned dir, int unsigned dst);
    int here = node;
    int unsigned hops = 0;
    do begin
      here = neighbour(here, dir);
      hops++;
    end while (hops < HOP_LIMIT && here >= 0 && xy_port(here, dst) == dir);
    return hops;
  endfunction

  function automatic bit turns_at(int unsigned node, int unsigned dir, int unsigned dst);
    int unsigned next = xy_port(node, dst);
    return next != dir && next != PORT_LOCAL;
  endfunction

  function automatic string dir_name(int unsigned dir);
    case (dir)
      PORT_NORTH: return "north";
      PORT_EAST: return "east";
      PORT_SOUTH: return "south";
      PORT_WEST: return "west";
      default: return "local";
    endcase
  endfunction

  function automatic logic [FLIT_DATA_W-1:0] random_payload();
    logic [FLIT_DATA_W-1:0] payload;
    for (int unsigned word = 0; word < FLIT_DATA_W / 32; word++) begin
      payload[word*32+:32] = $urandom;
    end
    return payload;
  endfunction

  // Queue one packet at a node
  function automatic void make_packet(int unsigned src, int unsigned vc, int unsigned dst,
                                      int unsigned length, int unsigned urgency = 0);
    flit_rec_t record;
    head_t head;
    packet_count++;
    for (int unsigned index = 0; index < length; index++) begin
      record = '0;
      record.serial = serial_count++;
      record.packet = packet_count;
      record.src = node_t'(src);
      record.dst = node_t'(dst);
      record.urgency = urgency_t'(urgency);
      record.flit.vc = vc_t'(vc);
      record.flit.head = (index == 0);
      record.flit.tail = (index == length - 1);
      if (index == 0) begin
        head = payload_to_head(random_payload());
        head.dst = node_t'(dst);
        head.src = node_t'(src);
        head.tclass = class_of_vc(vc_t'(vc));
        head.mtype = msg_type_e'({vc[0], 1'($urandom_range(1, 0))});
        head.urgency = URGENCY_W'(urgency);
        head.data_flits = DATA_FLITS_W'(length - 1);
        record.flit.payload = head_to_payload(head);
      end else begin
        record.flit.payload = random_payload();
      end
      record.flit.payload[SERIAL_LSB+:SERIAL_W] = record.serial;
      pending_q[src][vc].push_back(record);
    end
  endfunction

  function automatic int serial_of(flit_t flit);
    int unsigned serial = flit.payload[SERIAL_LSB+:SERIAL_W];
    if ($isunknown(flit)) begin
      fail($sformatf("flit with unknown bits: %h", flit));
      return -1;
    end
    if (!outstanding.exists(serial)) begin
      fail($sformatf("flit serial %0d on vc%0d was never sent or was already delivered", serial,
                     flit.vc));
      return -1;
    end
    return int'(serial);
  endfunction

  // First setup cycle of a buffered flit. A landing flit is allocated in its traversal cycle. A flit
  // from the node joins allocation in the cycle after its write when allocation runs ahead.
  function automatic int unsigned first_setup(int unsigned serial, int unsigned port);
    return enter_cycle[serial] + ((BYPASS && port == PORT_LOCAL) ? 2 : 1);
  endfunction

  // The sender holds the landing token of the next router's input VC
  function automatic bit token_free(int unsigned node, int unsigned dir, int unsigned vc);
    int next = neighbour(node, dir);
    if (next < 0) return 1'b0;
    return !reserve_used[next][opposite(dir)][vc] && !cut_arriving[next][opposite(dir)][vc];
  endfunction

  // Take a flit out of the buffer model: it must be the oldest of its VC there
  function automatic void leave_buffer(int unsigned serial, int unsigned node, string how);
    int unsigned port;
    int unsigned vc = outstanding[serial].flit.vc;
    if (!where_node.exists(serial) || where_node[serial] != int'(node)) begin
      fail($sformatf("flit %0d %s router %0d, which does not hold it", serial, how, node));
      return;
    end
    port = where_port[serial];

    // Count a flit at router 1's west input that lost its first setup cycle, with the next flit
    // of its VC written in the cycle after it
    if (watch_landed && node == 1 && port == PORT_WEST && buffer_q[node][port][vc].size() > 1 &&
        buffer_q[node][port][vc][0] == serial && cycle > first_setup(serial, port) + 1 &&
        enter_cycle[buffer_q[node][port][vc][1]] == enter_cycle[serial] + 1) begin
      seen_landed_skip++;
    end
    if (cycle <= first_setup(serial, port)) begin
      fail($sformatf("flit %0d %s router %0d in cycle %0d, written from %s in cycle %0d", serial,
                     how, node, cycle, dir_name(port), enter_cycle[serial]));
    end
    if (buffer_q[node][port][vc].size() == 0 || buffer_q[node][port][vc][0] != serial) begin
      fail($sformatf("flit %0d %s router %0d ahead of an older flit of %s vc%0d", serial, how,
                     node, dir_name(port), vc));
      foreach (buffer_q[node][port][vc][position]) begin
        if (buffer_q[node][port][vc][position] == serial) begin
          buffer_q[node][port][vc].delete(position);
          break;
        end
      end
    end else begin
      void'(buffer_q[node][port][vc].pop_front());
    end
    where_node.delete(serial);
    depart_cycle[serial * NUM_NODES + node] = cycle;
    if (port < NUM_DIRS) departed[node][port][vc] = 1'b1;
  endfunction

  // Write a flit into the buffer model and check that the slot existed
  function automatic void enter_buffer(int unsigned serial, int unsigned node, int unsigned port,
                                       bit landing);
    int unsigned vc = outstanding[serial].flit.vc;
    int unsigned limit = (port == PORT_LOCAL) ? VC_DEPTH : MESH_SLOTS;
    if (landing) begin
      if (reserve_used[node][port][vc]) begin
        fail($sformatf("flit %0d cut short at router %0d %s vc%0d, whose landing slot is taken",
                       serial, node, dir_name(port), vc));
      end
      if (buffer_q[node][port][vc].size() == VC_DEPTH - 1) seen_cut_last_slot++;
      reserve_used[node][port][vc] = 1'b1;
      seen_cut++;
    end
    buffer_q[node][port][vc].push_back(serial);
    where_node[serial] = int'(node);
    where_port[serial] = port;
    enter_cycle[serial] = cycle;
    if (port == PORT_LOCAL) source_write_cycle[serial] = cycle;
    if (buffer_q[node][port][vc].size() > VC_DEPTH) begin
      fail($sformatf("flit %0d written into a full buffer: router %0d %s vc%0d", serial, node,
                     dir_name(port), vc));
    end else if (port < NUM_DIRS &&
                 buffer_q[node][port][vc].size() - reserve_used[node][port][vc] > limit) begin
      fail($sformatf("router %0d %s vc%0d holds %0d flits on %0d credits and the landing slot",
                     node, dir_name(port), vc, buffer_q[node][port][vc].size(), limit));
    end
  endfunction

  // Check one flit ejected at a node against the reference model
  function automatic void check_ejection(int unsigned node, int unsigned serial, flit_t flit);
    int unsigned vc = flit.vc;
    int unsigned release_at;
    flit_rec_t   record;
    record = outstanding[serial];
    outstanding.delete(serial);
    if (node != record.dst) begin
      fail($sformatf("flit %0d (packet %0d, %0d to %0d) ejected at node %0d", serial,
                     record.packet, record.src, record.dst, node));
    end
    if (flit !== record.flit) begin
      fail($sformatf("flit %0d ejected on vc%0d head %0b tail %0b, sent vc%0d head %0b tail %0b%s",
                     serial, flit.vc, flit.head, flit.tail, record.flit.vc, record.flit.head,
                     record.flit.tail,
                     (flit.payload !== record.flit.payload) ? ", payload changed" : ""));
    end

    // Order per source, destination and VC
    if (order_q[record.src][record.dst][record.flit.vc].size() == 0 ||
        order_q[record.src][record.dst][record.flit.vc][0] != serial) begin
      fail($sformatf("flit %0d (%0d to %0d vc%0d) delivered out of order", serial, record.src,
                     record.dst, record.flit.vc));
      foreach (order_q[record.src][record.dst][record.flit.vc][position]) begin
        if (order_q[record.src][record.dst][record.flit.vc][position] == serial) begin
          order_q[record.src][record.dst][record.flit.vc].delete(position);
          break;
        end
      end
    end else begin
      void'(order_q[record.src][record.dst][record.flit.vc].pop_front());
    end

    // Packets contiguous per ejection VC
    if (flit.head) begin
      if (open_packet[node][vc] >= 0) begin
        fail($sformatf("node %0d vc%0d: head of packet %0d inside packet %0d", node, vc,
                       record.packet, open_packet[node][vc]));
      end
      open_packet[node][vc] = flit.tail ? -1 : int'(record.packet);
    end else begin
      if (open_packet[node][vc] != int'(record.packet)) begin
        fail($sformatf("node %0d vc%0d: body flit of packet %0d while packet %0d is open", node,
                       vc, record.packet, open_packet[node][vc]));
      end
      if (flit.tail) open_packet[node][vc] = -1;
    end

    // Ejection buffer space
    sink_count[node][vc]++;
    received[node][vc]++;
    if (sink_count[node][vc] > EJECT_DEPTH) begin
      fail($sformatf("node %0d vc%0d: flit %0d arrived at a full ejection buffer", node, vc,
                     serial));
    end
    release_at = cycle + $urandom_range(release_delay_max[node], 0);
    if (release_at > last_release[node][vc]) last_release[node][vc] = release_at;
    release_q[node][vc].push_back(last_release[node][vc]);
    eject_cycle_q.push_back(cycle);
    delivered_count++;
    if (flit.tail) begin
      if (int'(record.packet) == victim_packet) begin
        victim_done  = int'(cycle);
        victim_ahead = tails_at[node][vc] - victim_base;
      end
      tails_at[node][vc]++;
      if (watch_heads && head_inject.exists(record.packet)) check_delivery(record);
    end
    if (head_passed.exists(record.packet) && flit.tail) head_passed.delete(record.packet);
  endfunction

  // Rank the setup requests that want each link: aged first, then nearer
  function automatic void rank_requests(ssr_t [NUM_DIRS-1:0] ssr[NUM_NODES],
                                        output top_t top[NUM_NODES][NUM_DIRS]);
    int upstream;
    bit nearest_plain_seen;
    int unsigned nearest_plain;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        top[node][dir] = '{default: 0};
        nearest_plain_seen = 1'b0;
        nearest_plain = 0;
        if (neighbour(node, dir) < 0) continue;
        for (int unsigned distance = 0; distance < HOP_LIMIT; distance++) begin
          upstream = advance(node, opposite(dir), distance);
          if (upstream < 0) break;
          if (ssr[upstream][dir].valid !== 1'b1 || ssr[upstream][dir].hops <= distance) continue;
          if (!ssr[upstream][dir].aged && !nearest_plain_seen) begin
            nearest_plain_seen = 1'b1;
            nearest_plain = distance;
          end
          if (ssr[upstream][dir].aged && nearest_plain_seen && nearest_plain < distance) begin
            top[node][dir].aged_over_near = 1'b1;
          end
          if (!top[node][dir].valid ||
              (ssr[upstream][dir].aged && !top[node][dir].ssr.aged)) begin
            top[node][dir].valid = 1'b1;
            top[node][dir].source = upstream;
            top[node][dir].distance = distance;
            top[node][dir].ssr = ssr[upstream][dir];
          end
        end
        if (top[node][dir].valid && top[node][dir].distance != 0 && ssr[node][dir].valid === 1'b1) begin
          top[node][dir].local_lower = 1'b1;
        end
        if (!top[node][dir].ssr.aged) top[node][dir].aged_over_near = 1'b0;
      end
    end
  endfunction

  // Fields of a setup request that disagree with the flit it names, empty when all agree
  function automatic string request_problem(int unsigned node, int unsigned dir, ssr_t request,
                                            flit_rec_t record);
    int unsigned planned = planned_hops(node, dir, record.dst);
    if (request.urgency != record.urgency) begin
      return $sformatf("urgency %0d, packet urgency %0d", request.urgency, record.urgency);
    end
    if (request.head && (request.dst_x != coord_t'(record.dst % MESH_X) ||
                         request.dst_y != coord_t'(record.dst / MESH_X))) begin
      return $sformatf("destination (%0d,%0d), head to (%0d,%0d)", request.dst_x, request.dst_y,
                       record.dst % MESH_X, record.dst / MESH_X);
    end
    if (request.hops != 1 && request.hops != planned) begin
      return $sformatf("%0d hops, not 1 or the planned stop at %0d", request.hops, planned);
    end
    return "";
  endfunction

  // A request is sent only by a qualified candidate: credit, or landing token beyond the next
  // router, and a free output VC for a head or its own for a body flit
  function automatic void check_qualified(int unsigned node, int unsigned dir, ssr_t request,
                                          int unsigned serial);
    flit_rec_t record = outstanding[serial];
    int next = neighbour(node, dir);
    grant_ok_now[node][dir] = grant_check(node, dir, request, record);
    if (request.hops > 1) begin
      if (!token_free(node, dir, request.vc)) begin
        fail($sformatf("router %0d %s vc%0d request for flit %0d with %0d hops while the landing slot of router %0d is taken",
                       node, dir_name(dir), request.vc, serial, request.hops, next));
      end
    end else if (credit_used[node][dir][request.vc] >= MESH_SLOTS) begin
      fail($sformatf("router %0d %s vc%0d request for flit %0d with no credit (%0d of %0d lent)",
                     node, dir_name(dir), request.vc, serial, credit_used[node][dir][request.vc],
                     MESH_SLOTS));
    end
    if (request.head && link_open[node][dir][request.vc] >= 0) begin
      fail($sformatf("router %0d %s vc%0d head request of packet %0d while packet %0d holds the output VC",
                     node, dir_name(dir), request.vc, record.packet,
                     link_open[node][dir][request.vc]));
    end else if (!request.head && link_open[node][dir][request.vc] != int'(record.packet)) begin
      fail($sformatf("router %0d %s vc%0d body request of packet %0d while the output VC is held by %0d",
                     node, dir_name(dir), request.vc, record.packet,
                     link_open[node][dir][request.vc]));
    end
  endfunction

  // Grant check on the registered state of the setup cycle: the credit or landing token that the
  // request's hops need, and the output VC free for a head or held by its packet
  function automatic bit grant_check(int unsigned node, int unsigned dir, ssr_t request,
                                     flit_rec_t record);
    bit resource;
    bit vc_ok;
    if (request.hops > 1) resource = token_free(node, dir, request.vc);
    else resource = credit_used[node][dir][request.vc] < MESH_SLOTS;
    if (request.head) vc_ok = link_open[node][dir][request.vc] < 0;
    else vc_ok = link_open[node][dir][request.vc] == int'(record.packet);
    return resource && vc_ok;
  endfunction

  // Check this cycle's setup requests against the flits each router holds
  function automatic void check_requests(ssr_t [NUM_DIRS-1:0] ssr[NUM_NODES],
                                         output int local_serial[NUM_NODES][NUM_DIRS]);
    int unsigned serial;
    int chosen;
    int early;
    int misfit;
    string problem;
    string misfit_problem;
    ssr_t request;
    flit_rec_t record;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        local_serial[node][dir] = -1;
        grant_ok_now[node][dir] = 1'b1;
        request = ssr[node][dir];
        if ($isunknown(request.valid)) begin
          fail($sformatf("router %0d %s setup request valid is unknown", node, dir_name(dir)));
          continue;
        end
        if (!request.valid) continue;
        if (!BYPASS) begin
          fail($sformatf("router %0d drives a setup request with a hop limit of one", node));
          continue;
        end
        if ($isunknown(request)) begin
          fail($sformatf("router %0d %s setup request has unknown fields", node, dir_name(dir)));
          continue;
        end
        if (neighbour(node, dir) < 0) begin
          fail($sformatf("router %0d requests its %s edge link", node, dir_name(dir)));
          continue;
        end
        if (request.hops == 0 || request.hops > HOP_LIMIT) begin
          fail($sformatf("router %0d %s setup request with %0d hops", node, dir_name(dir),
                         request.hops));
        end

        // Find the front flit the request names, ready for setup and with matching fields
        chosen = -1;
        early = -1;
        misfit = -1;
        misfit_problem = "";
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (buffer_q[node][port][request.vc].size() == 0) continue;
          serial = buffer_q[node][port][request.vc][0];
          record = outstanding[serial];
          if (record.flit.head != request.head || record.flit.tail != request.tail ||
              xy_port(node, record.dst) != dir) begin
            continue;
          end
          if (first_setup(serial, port) > cycle) begin
            if (early < 0) early = int'(serial);
            continue;
          end
          problem = request_problem(node, dir, request, record);
          if (problem == "") begin
            if (chosen < 0) chosen = int'(serial);
          end else if (misfit < 0) begin
            misfit = int'(serial);
            misfit_problem = problem;
          end
        end
        if (chosen < 0 && misfit >= 0 && !first_request.exists(misfit)) begin
          first_request[misfit] = cycle;
        end else if (chosen < 0 && misfit < 0 && early >= 0 && !first_request.exists(early)) begin
          first_request[early] = cycle;
        end
        if (chosen >= 0) begin
          local_serial[node][dir] = chosen;
          if (!first_request.exists(chosen)) first_request[chosen] = cycle;
          check_qualified(node, dir, request, chosen);
        end else if (misfit >= 0) begin
          fail($sformatf("router %0d %s setup request vc%0d for flit %0d: %s", node, dir_name(dir),
                         request.vc, misfit, misfit_problem));
        end else if (early >= 0) begin
          fail($sformatf("router %0d %s setup request vc%0d for flit %0d, written in cycle %0d from %s, before its first setup cycle",
                         node, dir_name(dir), request.vc, early, enter_cycle[early],
                         dir_name(where_port[early])));
        end else begin
          fail($sformatf("router %0d %s setup request vc%0d head %0b tail %0b matches no flit it holds",
                         node, dir_name(dir), request.vc, request.head, request.tail));
        end
      end
    end
  endfunction

  // Follow every flit on the mesh links in this cycle and check it against last cycle's ranking
  function automatic void observe_links();
    int serial;
    int prev;
    int here;
    int unsigned length;
    chain_t chain;
    top_t top;
    bit stopped_ok;
    chain_q.delete();
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        link_serial[node][dir] = -1;
        link_start[node][dir]  = -1;
        if ($isunknown(probe_flit[node][dir].valid)) begin
          fail($sformatf("router %0d %s link valid is unknown", node, dir_name(dir)));
        end else if (probe_flit[node][dir].valid) begin
          if (neighbour(node, dir) < 0) begin
            fail($sformatf("router %0d sends a flit off the %s edge", node, dir_name(dir)));
          end else begin
            link_serial[node][dir] = serial_of(probe_flit[node][dir].flit);
          end
        end
      end
    end

    // Chains start where the flit did not arrive on the straight input in this cycle
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        serial = link_serial[node][dir];
        if (serial < 0) continue;
        prev = neighbour(node, opposite(dir));
        if (prev >= 0 && link_serial[prev][dir] == serial) continue;
        length = 0;
        here = node;
        while (here >= 0 && link_serial[here][dir] == serial) begin
          link_start[here][dir] = int'(node);
          if (probe_flit[here][dir].flit !== outstanding[serial].flit) begin
            fail($sformatf("flit %0d changed on the %s link of router %0d", serial, dir_name(dir),
                           here));
          end
          if (xy_port(here, outstanding[serial].dst) != dir) begin
            fail($sformatf("flit %0d (to %0d) leaves router %0d %s, off its XY route", serial,
                           outstanding[serial].dst, here, dir_name(dir)));
          end
          length++;
          here = neighbour(here, dir);
        end
        chain.serial = serial;
        chain.start = node;
        chain.dir = dir;
        chain.length = length;
        chain.stop = (here >= 0) ? here : node;
        chain.cut = 1'b0;
        if (here < 0) fail($sformatf("flit %0d ran off the mesh", serial));
        if (length > HOP_LIMIT) begin
          fail($sformatf("flit %0d crossed %0d links in one cycle, hop limit %0d", serial, length,
                         HOP_LIMIT));
        end
        if (BYPASS && history_valid) begin
          if (ssr_prev[node][dir].valid === 1'b1) begin
            if (length > ssr_prev[node][dir].hops) begin
              fail($sformatf("flit %0d crossed %0d links on a request of %0d hops", serial, length,
                             ssr_prev[node][dir].hops));
            end
            chain.cut = length < ssr_prev[node][dir].hops;
          end
          for (int unsigned step = 0; step < length; step++) begin
            here = advance(node, dir, step);
            top  = top_prev[here][dir];
            if (!top.valid) begin
              fail($sformatf("flit %0d on the %s link of router %0d, which no request wanted",
                             serial, dir_name(dir), here));
            end else if (top.source != node || top.distance != step) begin
              fail($sformatf(
                   "flit %0d from router %0d on the %s link of router %0d, whose top request came from router %0d",
                   serial, node, dir_name(dir), here, top.source));
            end else if (top.ssr.vc != outstanding[serial].flit.vc ||
                         top.ssr.head != outstanding[serial].flit.head ||
                         top.ssr.tail != outstanding[serial].flit.tail) begin
              fail($sformatf(
                   "flit %0d on the %s link of router %0d is vc%0d head %0b tail %0b, top request vc%0d head %0b tail %0b",
                   serial, dir_name(dir), here, outstanding[serial].flit.vc,
                   outstanding[serial].flit.head, outstanding[serial].flit.tail, top.ssr.vc,
                   top.ssr.head, top.ssr.tail));
            end else if (top.ssr.urgency != outstanding[serial].urgency) begin
              fail($sformatf("flit %0d on the %s link of router %0d has urgency %0d, top request %0d",
                             serial, dir_name(dir), here, outstanding[serial].urgency,
                             top.ssr.urgency));
            end else if (top.ssr.head &&
                         (top.ssr.dst_x != coord_t'(outstanding[serial].dst % MESH_X) ||
                          top.ssr.dst_y != coord_t'(outstanding[serial].dst / MESH_X))) begin
              fail($sformatf("head %0d on the %s link of router %0d goes to node %0d, top request to (%0d,%0d)",
                             serial, dir_name(dir), here, outstanding[serial].dst, top.ssr.dst_x,
                             top.ssr.dst_y));
            end
          end
        end
        if (length > 1) seen_bypass_links += length - 1;
        chain_q.push_back(chain);
      end
    end

    // A local top request is granted unless it fails the grant check, and then it is withheld
    if (BYPASS && history_valid) begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (top_prev[node][dir].valid && top_prev[node][dir].distance == 0 &&
              link_start[node][dir] != int'(node)) begin
            if (grant_ok_prev[node][dir]) begin
              fail($sformatf("router %0d did not send its own top request on its %s link", node,
                             dir_name(dir)));
            end else begin
              seen_withheld++;
            end
          end
        end
      end
    end
  endfunction

  // Per-link packet contiguity and the routers a head passed
  function automatic void track_packets(chain_t chain);
    flit_rec_t record = outstanding[chain.serial];
    int here;
    for (int unsigned step = 0; step < chain.length; step++) begin
      here = advance(chain.start, chain.dir, step);
      crossings[here][chain.dir][record.flit.vc]++;
      if (step != 0) passed_at[here][chain.dir][record.flit.vc]++;
      if (step != 0 && record.flit.head && !record.flit.tail) begin
        claimed_passing[here][chain.dir][record.flit.vc] = 1'b1;
      end
      if (record.flit.head) begin
        if (link_open[here][chain.dir][record.flit.vc] >= 0) begin
          fail($sformatf("router %0d %s link vc%0d: head of packet %0d inside packet %0d", here,
                         dir_name(chain.dir), record.flit.vc, record.packet,
                         link_open[here][chain.dir][record.flit.vc]));
        end
        link_open[here][chain.dir][record.flit.vc] = record.flit.tail ? -1 : int'(record.packet);
      end else begin
        if (link_open[here][chain.dir][record.flit.vc] != int'(record.packet)) begin
          fail($sformatf("router %0d %s link vc%0d: body of packet %0d while packet %0d is open",
                         here, dir_name(chain.dir), record.flit.vc, record.packet,
                         link_open[here][chain.dir][record.flit.vc]));
        end
        if (record.flit.tail) link_open[here][chain.dir][record.flit.vc] = -1;
      end
      if (step != 0 && record.flit.head && !record.flit.tail) begin
        if (!head_passed.exists(record.packet)) head_passed[record.packet] = '0;
        head_passed[record.packet][here] = 1'b1;
      end
    end
    if (!record.flit.head && chain.cut && head_passed.exists(record.packet) &&
        head_passed[record.packet][chain.stop]) begin
      seen_body_cut++;
      if (vc_taken_by[chain.stop][chain.dir][record.flit.vc] == int'(record.packet)) begin
        seen_forecast_lock++;
      end
      if ((chain.dir == PORT_EAST || chain.dir == PORT_WEST) &&
          chain.stop % MESH_X != record.dst % MESH_X &&
          chain.stop / MESH_X != record.dst / MESH_X) begin
        seen_body_turn++;
      end
    end
    if (!first_length.exists(chain.serial) && chain.start == record.src) begin
      first_length[chain.serial] = chain.length;
    end
    if (chain.stop == record.dst) write_cycle[chain.serial] = cycle;
  endfunction

  function automatic int chain_from(int unsigned start, int unsigned dir);
    foreach (chain_q[index]) begin
      if (chain_q[index].start == start && chain_q[index].dir == dir) return index;
    end
    return -1;
  endfunction

  // Count the listed scenarios from last cycle's requests and this cycle's links
  function automatic void detect_scenarios();
    top_t top;
    top_t incoming;
    int upstream;
    int next;
    int index;
    int stop;
    int lower;
    int unsigned in_port;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        top = top_prev[node][dir];
        if (!top.valid) continue;
        in_port = opposite(dir);

        // Farther aged request above a nearer one
        if (top.aged_over_near) begin
          seen_far_aged++;
          if (link_start[node][dir] == int'(top.source)) seen_far_aged_carried++;
        end
        if (top.distance == 0) continue;
        upstream = neighbour(node, in_port);
        incoming = top_prev[upstream][dir];
        index = chain_from(top.source, dir);
        stop = (index >= 0) ? int'(chain_q[index].stop) : int'(top.source);

        // Grant of a passing top request whose flit stopped upstream
        if (incoming.valid && incoming.source == top.source && link_serial[upstream][dir] < 0 &&
            link_serial[node][dir] < 0 && empty_at_setup[node][in_port][top.ssr.vc]) begin
          seen_unused_grant++;
          next = advance(top.source, dir, top.ssr.hops);
          if (index >= 0 && next >= 0 &&
              turns_at(next, dir, outstanding[chain_q[index].serial].dst)) begin
            seen_unused_grant_turn++;
          end
        end

        // Top request that lost the incoming link, with a local winner below it
        if (incoming.valid && incoming.source != top.source && top.local_lower) begin
          seen_lost_upstream++;
          if (top.ssr.aged && incoming.distance == 0 && incoming.ssr.aged) seen_lost_upstream_aged++;
          if (link_serial[node][dir] >= 0) begin
            fail($sformatf("router %0d sent a flit on its %s link after its top request lost upstream",
                           node, dir_name(dir)));
          end
        end

        // Top request stopped here, with a lower request not promoted
        if (incoming.valid && incoming.source == top.source && stop == int'(node) &&
            index >= 0 && top.local_lower) begin
          seen_not_promoted++;
          if (link_serial[node][dir] >= 0) begin
            fail($sformatf("router %0d promoted a lower request onto its %s link", node,
                           dir_name(dir)));
          end
          lower = local_serial_prev[node][dir];
          next = neighbour(node, dir);
          if (lower >= 0 && next >= 0 && outstanding.exists(lower) &&
              xy_port(next, outstanding[lower].dst) != dir) begin
            seen_not_promoted_turn++;
          end
          if (top.ssr.aged) begin
            if (!empty_at_setup[node][in_port][top.ssr.vc]) begin
              seen_aged_stop_buffer++;
            end else if (next >= 0 && top.ssr.hops > top.distance + 1 &&
                         reserve_at_setup[next][in_port][top.ssr.vc]) begin
              seen_aged_stop_token++;
            end
          end
          if (top.ssr.aged && top.ssr.head && ssr_prev[node][dir].valid &&
              !ssr_prev[node][dir].head && ssr_prev[node][dir].vc == top.ssr.vc) begin
            seen_naive++;
          end
        end

        // Landing token returned for a passing request whose flit never came
        if (incoming.valid && incoming.source == top.source && link_serial[upstream][dir] < 0 &&
            probe_token[node][in_port][top.ssr.vc] === 1'b1 &&
            !refilled[node][in_port][top.ssr.vc]) begin
          seen_token_unused++;
        end
      end
    end
  endfunction

  // Front flit of a router's input VC that allocation could offer in the cycle before this one
  function automatic int offered_front(int unsigned node, int unsigned port, int unsigned vc,
                                       int unsigned dir);
    int unsigned serial;
    if (buffer_q[node][port][vc].size() == 0) return -1;
    serial = buffer_q[node][port][vc][0];
    if (xy_port(node, outstanding[serial].dst) != dir) return -1;
    if (first_setup(serial, port) > cycle) return -1;
    return int'(serial);
  endfunction

  // Count the cases of the pipeline with allocation one cycle ahead. The request checks decide
  // the outcome, these counts only show that each case was reached. The first two count only a
  // router whose one offered flit for the output makes it the candidate.
  function automatic void detect_pipeline();
    int front;
    int tail_serial;
    int up;
    int unsigned flow;
    int unsigned offered;
    top_t top;
    ssr_t tail_request;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        if (neighbour(node, dir) < 0) continue;
        offered = 0;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
            if (offered_front(node, port, vc, dir) >= 0) offered++;
          end
        end
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (offered != 1) break;

          // Allocation saw a credit, then a passing flit took the last one
          if (credit_passer[node][dir][vc] >= 0 && credit_used[node][dir][vc] >= MESH_SLOTS &&
              credit_free_prev[node][dir][vc] > credit_returned_prev[node][dir][vc]) begin
            for (int unsigned port = 0; port < NUM_PORTS; port++) begin
              front = offered_front(node, port, vc, dir);
              if (front >= 0 && (planned_hops(node, dir, outstanding[front].dst) == 1 ||
                                 !token_free(node, dir, vc))) begin
                seen_credit_taken++;
                if (trace) begin
                  $display("trace %0d: router %0d %s vc%0d offers flit %0d after a passing flit took the last credit",
                           cycle, node, dir_name(dir), vc, front);
                end
                break;
              end
            end
          end

          // Allocation saw the output VC free, then a passing head claimed it
          if (claimed_passing[node][dir][vc] && link_open_prev[node][dir][vc] < 0) begin
            for (int unsigned port = 0; port < NUM_PORTS; port++) begin
              front = offered_front(node, port, vc, dir);
              if (front >= 0 && outstanding[front].flit.head &&
                  int'(outstanding[front].packet) != link_open[node][dir][vc]) begin
                seen_vc_taken++;
                vc_taken_by[node][dir][vc] = link_open[node][dir][vc];
                break;
              end
            end
          end
        end

        // A tail outranked by an aged passing request, with a new head for its output VC behind
        tail_serial = local_serial_prev[node][dir];
        tail_request = ssr_prev[node][dir];
        top = top_prev[node][dir];
        if (tail_serial >= 0 && tail_request.tail && !tail_request.head && top.valid &&
            top.distance != 0 && top.ssr.aged && where_node.exists(tail_serial) &&
            where_node[tail_serial] == int'(node)) begin
          for (int unsigned port = 0; port < NUM_PORTS; port++) begin
            if (port == where_port[tail_serial]) continue;
            front = offered_front(node, port, tail_request.vc, dir);
            if (front >= 0 && outstanding[front].flit.head &&
                outstanding[front].packet != outstanding[tail_serial].packet) begin
              seen_tail_outranked++;
              break;
            end
          end
        end
      end

      // A flit expected to stop here that never came, at an empty VC
      for (int unsigned port = 0; port < NUM_DIRS; port++) begin
        up = neighbour(node, port);
        if (up < 0) continue;
        flow = opposite(port);
        top = top_prev[up][flow];
        if (top.valid && top.distance != 0 && top.ssr.hops == top.distance + 1 &&
            link_serial[up][flow] < 0 && buffer_q[node][port][top.ssr.vc].size() == 0) begin
          seen_landing_missing++;
        end
      end
    end
  endfunction

  // Count the cases in which a credit, token or output VC changes between allocation and setup.
  // Each count names the setup cycle observed now and its allocation cycle before it.
  function automatic void detect_setup_cases(ssr_t [NUM_DIRS-1:0] ssr[NUM_NODES]);
    int front;
    int tail_serial;
    int next;
    top_t top;
    chain_t chain;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        next = neighbour(node, dir);
        if (next < 0) continue;
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin

          // Allocation saw one credit, a passing flit took it at the end of that cycle and no
          // return arrives in the setup cycle
          if (credit_passer[node][dir][vc] >= 0 && credit_used[node][dir][vc] >= MESH_SLOTS &&
              credit_free_prev[node][dir][vc] >= 1 && credit_returned[node][dir][vc] == 0) begin
            for (int unsigned port = 0; port < NUM_PORTS; port++) begin
              front = offered_front(node, port, vc, dir);
              if (front < 0) continue;
              if (planned_hops(node, dir, outstanding[front].dst) == 1) begin
                seen_credit_setup++;
              end else if (!token_free(node, dir, vc)) begin
                seen_credit_setup++;
                seen_credit_setup_fallback++;
              end
            end
          end
        end
      end
    end

    // A flit cut short at the next router, with the next flit of its VC behind it planned past
    // that router and set up now on the token that the cut flit took
    foreach (chain_q[index]) begin
      chain = chain_q[index];
      if (!chain.cut || chain.length != 1) continue;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        front = offered_front(chain.start, port, outstanding[chain.serial].flit.vc, chain.dir);
        if (front >= 0 && planned_hops(chain.start, chain.dir, outstanding[front].dst) > 1 &&
            !token_free(chain.start, chain.dir, outstanding[chain.serial].flit.vc)) begin
          seen_due_token_cut++;
          if (trace) begin
            $display("trace %0d: flit %0d cut short at router %0d, flit %0d set up behind it at router %0d",
                     cycle, chain.serial, chain.stop, front, chain.start);
          end
        end
      end
    end

    // A tail outranked by an aged passing request in the cycle before, a head of another input
    // for the same output VC that plans to pass the next router, and a next router that would
    // let it pass: its buffer of the VC is empty, its output VC is free, it sends no request of
    // its own on the link and the sender holds the landing token
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        next = neighbour(node, dir);
        tail_serial = local_serial_prev[node][dir];
        top = top_prev[node][dir];
        if (next < 0 || tail_serial < 0 || !ssr_prev[node][dir].tail || ssr_prev[node][dir].head ||
            !top.valid || top.distance == 0 || !top.ssr.aged || !where_node.exists(tail_serial) ||
            where_node[tail_serial] != int'(node)) begin
          continue;
        end
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (port == where_port[tail_serial]) continue;
          front = offered_front(node, port, ssr_prev[node][dir].vc, dir);
          if (front >= 0 && outstanding[front].flit.head &&
              outstanding[front].packet != outstanding[tail_serial].packet &&
              planned_hops(node, dir, outstanding[front].dst) > 1) begin
            seen_withheld_head_setup++;
            if (empty_at_setup[next][opposite(dir)][ssr_prev[node][dir].vc] &&
                ssr[next][dir].valid !== 1'b1 && token_free(node, dir, ssr_prev[node][dir].vc) &&
                link_open[next][dir][ssr_prev[node][dir].vc] < 0) begin
              seen_withheld_head_free++;
            end
            break;
          end
        end
      end
    end
  endfunction

  // Count a credit return against the sender's lent credits
  function automatic void return_credit(int unsigned node, int unsigned port, int unsigned vc);
    int sender = neighbour(node, port);
    int unsigned flow = opposite(port);
    if (sender < 0) return;
    if (credit_used[sender][flow][vc] == 0) begin
      fail($sformatf("router %0d %s vc%0d returns a credit that router %0d never spent", node,
                     dir_name(port), vc, sender));
    end else begin
      credit_used[sender][flow][vc]--;
    end
    credit_returned[sender][flow][vc]++;
  endfunction

  // Every slot freed on a mesh input returns, in the cycle its flit leaves, the landing token
  // while the landing slot is in use and a credit otherwise. The reserve follows the returns seen,
  // so a return out of order is reported once and the slot counts stay those of the design.
  function automatic void check_returns();
    int sender;
    int unsigned flow;
    bit passing;
    bit credit;
    bit token;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned port = 0; port < NUM_DIRS; port++) begin
        flow = opposite(port);
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          credit = probe_credit[node][port][channel] === 1'b1;
          token = probe_token[node][port][channel] === 1'b1;
          if ($isunknown(probe_credit[node][port][channel])) begin
            fail($sformatf("router %0d %s vc%0d credit return is unknown", node, dir_name(port),
                           channel));
            continue;
          end
          if (credit) return_credit(node, port, channel);
          if (departed[node][port][channel]) begin
            if (reserve_used[node][port][channel]) begin
              if (token) begin
                reserve_used[node][port][channel] = 1'b0;
                refilled[node][port][channel] = 1'b1;
              end else begin
                fail($sformatf(
                     "router %0d %s vc%0d freed a slot while its landing slot was in use and returned %s, not the landing token",
                     node, dir_name(port), channel, credit ? "a credit" : "nothing"));
              end
            end else if (!credit) begin
              fail($sformatf("router %0d %s vc%0d returns no credit for the slot freed", node,
                             dir_name(port), channel));
            end
          end else if (credit) begin
            fail($sformatf("router %0d %s vc%0d returns a credit with no flit leaving", node,
                           dir_name(port), channel));
          end
          passing = history_valid && top_prev[node][flow].valid &&
              top_prev[node][flow].distance != 0 && top_prev[node][flow].ssr.vc == channel;
          if (token && !refilled[node][port][channel] && !passing) begin
            fail($sformatf("router %0d %s vc%0d returns a landing token with no cause", node,
                           dir_name(port), channel));
          end

          // The sender holds no token while the landing slot is in use, so a straight-back
          // return then would be a second token
          if (token && !refilled[node][port][channel] && reserve_used[node][port][channel]) begin
            fail($sformatf("router %0d %s vc%0d returns a landing token straight back while its landing slot is in use",
                           node, dir_name(port), channel));
          end

          // Straight-back return for a local request that its router withheld
          sender = neighbour(node, port);
          if (token && passing && top_prev[node][flow].distance == 1 && sender >= 0) begin
            if (link_serial[sender][flow] < 0 && top_prev[sender][flow].valid &&
                top_prev[sender][flow].source == top_prev[node][flow].source &&
                !grant_ok_prev[sender][flow]) begin
              seen_withheld_passed++;
            end
          end
        end
      end
    end
  endfunction

  // One clock edge: observe the cycle that ended, then drive the next one
  function automatic void step();
    logic [NUM_NODES-1:0][NUM_VCS-1:0] credit_next;
    link_t [NUM_NODES-1:0] flit_next;
    ssr_t [NUM_DIRS-1:0] ssr_now[NUM_NODES];
    top_t top_now[NUM_NODES][NUM_DIRS];
    int local_serial_now[NUM_NODES][NUM_DIRS];
    bit written[NUM_NODES][NUM_DIRS][NUM_VCS];
    int unsigned candidates[$];
    int unsigned vc;
    int serial;
    int sender;
    chain_t chain;
    head_t head;

    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      ssr_now[node] = probe_ssr[node];
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          refilled[node][dir][channel] = 1'b0;
          departed[node][dir][channel] = 1'b0;
          written[node][dir][channel] = 1'b0;
          cut_arriving[node][dir][channel] = 1'b0;
          claimed_passing[node][dir][channel] = 1'b0;
          credit_passer[node][dir][channel] = -1;
          credit_returned[node][dir][channel] = 0;
          if ($isunknown(probe_token[node][dir][channel])) begin
            fail($sformatf("router %0d %s token return is unknown", node, dir_name(dir)));
          end else if (!BYPASS && probe_token[node][dir][channel]) begin
            fail($sformatf("router %0d returns a landing token with a hop limit of one", node));
          end
        end
      end
    end

    // Departures: flits leaving a buffer on a link or to the node
    observe_links();
    if (watch_heads) watch_overtakes();
    foreach (chain_q[index]) begin
      leave_buffer(chain_q[index].serial, chain_q[index].start, "leaves");
      track_packets(chain_q[index]);
    end
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      if ($isunknown(rtr_node_flit[node].valid)) begin
        fail($sformatf("node %0d ejection valid is unknown", node));
      end else if (rtr_node_flit[node].valid) begin
        serial = serial_of(rtr_node_flit[node].flit);
        if (serial >= 0) begin
          leave_buffer(serial, node, "is ejected from");
          check_ejection(node, serial, rtr_node_flit[node].flit);
        end
      end
    end

    check_returns();

    // Spend the credit or landing slot of every flit that stops on this cycle's links
    foreach (chain_q[index]) begin
      chain = chain_q[index];
      vc = outstanding[chain.serial].flit.vc;
      if (chain.cut) begin
        cut_arriving[chain.stop][opposite(chain.dir)][vc] = 1'b1;
      end else begin
        sender = advance(chain.start, chain.dir, chain.length - 1);
        credit_used[sender][chain.dir][vc]++;
        if (chain.start != sender) credit_passer[sender][chain.dir][vc] = int'(chain.serial);
        if (credit_used[sender][chain.dir][vc] > MESH_SLOTS) begin
          fail($sformatf("router %0d %s vc%0d sent flit %0d with no credit left", sender,
                         dir_name(chain.dir), vc, chain.serial));
        end
      end
    end

    // Setup view of this cycle: requests against the flits that stay, reserves after refills
    check_requests(ssr_now, local_serial_now);
    foreach (chain_q[index]) begin
      written[chain_q[index].stop][opposite(chain_q[index].dir)]
          [outstanding[chain_q[index].serial].flit.vc] = 1'b1;
    end
    if (history_valid) begin
      detect_scenarios();
      detect_pipeline();
    end
    watch_review_cases();
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          empty_at_setup[node][dir][channel] = buffer_q[node][dir][channel].size() == 0 &&
              !written[node][dir][channel];
          reserve_at_setup[node][dir][channel] = reserve_used[node][dir][channel];
        end
      end
    end
    if (history_valid && BYPASS) detect_setup_cases(ssr_now);

    // Arrivals: the end of every chain and the injected flits
    foreach (chain_q[index]) begin
      chain = chain_q[index];
      if (trace) begin
        $display("trace %0d: flit %0d vc%0d from router %0d %s crosses %0d links to router %0d%s, %0d buffered there",
                 cycle, chain.serial, outstanding[chain.serial].flit.vc, chain.start,
                 dir_name(chain.dir), chain.length, chain.stop, chain.cut ? " cut short" : "",
                 buffer_q[chain.stop][opposite(chain.dir)][outstanding[chain.serial].flit.vc].size());
      end
      enter_buffer(chain.serial, chain.stop, opposite(chain.dir), chain.cut);
    end
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      if (injected[node] >= 0 && outstanding.exists(injected[node])) begin
        if (trace) begin
          $display("trace %0d: flit %0d vc%0d written into router %0d from its node, to %0d",
                   cycle, injected[node], outstanding[injected[node]].flit.vc, node,
                   outstanding[injected[node]].dst);
        end
        enter_buffer(injected[node], node, PORT_LOCAL, 1'b0);
      end
      injected[node] = -1;
    end

    // Rank this cycle's requests for the next one
    rank_requests(ssr_now, top_now);
    if (trace) begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (ssr_now[node][dir].valid === 1'b1) begin
            $display("trace %0d: router %0d %s request vc%0d head %0b tail %0b hops %0d aged %0b",
                     cycle, node, dir_name(dir), ssr_now[node][dir].vc, ssr_now[node][dir].head,
                     ssr_now[node][dir].tail, ssr_now[node][dir].hops, ssr_now[node][dir].aged);
          end
          for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
            if (probe_token[node][dir][channel] === 1'b1) begin
              $display("trace %0d: router %0d %s vc%0d token return", cycle, node, dir_name(dir),
                       channel);
            end
          end
        end
      end
    end
    ssr_prev = ssr_now;
    top_prev = top_now;
    grant_ok_prev = grant_ok_now;
    local_serial_prev = local_serial_now;
    history_valid = 1'b1;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          credit_free_prev[node][dir][channel] = MESH_SLOTS - credit_used[node][dir][channel];
          credit_returned_prev[node][dir][channel] = credit_returned[node][dir][channel];
          link_open_prev[node][dir][channel] = link_open[node][dir][channel];
        end
      end
    end

    // Count returned injection credits
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if ($isunknown(rtr_node_credit[node][channel])) begin
          fail($sformatf("node %0d vc%0d injection credit is unknown", node, channel));
        end else if (rtr_node_credit[node][channel]) begin
          up_credit[node][channel]++;
          if (up_credit[node][channel] > VC_DEPTH) begin
            fail($sformatf("node %0d vc%0d: injection credit returned beyond %0d", node, channel,
                           VC_DEPTH));
            up_credit[node][channel] = VC_DEPTH;
          end
        end
      end
    end

    // Return ejection credits, at most one per VC per cycle
    credit_next = '0;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (release_q[node][channel].size() != 0 && release_q[node][channel][0] <= cycle &&
            (!eject_hold[node][channel] || cycle % eject_period[node][channel] == 0)) begin
          void'(release_q[node][channel].pop_front());
          sink_count[node][channel]--;
          credit_next[node][channel] = 1'b1;
        end
      end
    end
    node_rtr_credit <= credit_next;

    // Inject at most one flit per node, only with a credit
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      flit_next[node] = '0;
      candidates.delete();
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (pending_q[node][channel].size() != 0 && up_credit[node][channel] != 0) begin
          candidates.push_back(channel);
        end
      end
      if (candidates.size() != 0 && $urandom_range(99, 0) < send_rate[node]) begin
        vc = candidates[$urandom_range(candidates.size()-1, 0)];
        pending_q[node][vc][0].inject_cycle = cycle + 1;
        if (stamp_time && pending_q[node][vc][0].flit.head) begin
          head = payload_to_head(pending_q[node][vc][0].flit.payload);
          head.inject_time = TIME_W'(cycle + 1);
          pending_q[node][vc][0].flit.payload[HEAD_USED_W-1:0] = head;
        end
        if (watch_heads && pending_q[node][vc][0].flit.head) begin
          head_inject[pending_q[node][vc][0].packet] = cycle + 1;
        end
        if (int'(pending_q[node][vc][0].serial) == victim_serial) begin
          victim_inject = cycle + 1;
          victim_base = tails_at[pending_q[node][vc][0].dst][vc];
        end
        last_inject_cycle = cycle + 1;
        flit_next[node].valid = 1'b1;
        flit_next[node].flit = pending_q[node][vc][0].flit;
        outstanding[pending_q[node][vc][0].serial] = pending_q[node][vc][0];
        injected[node] = int'(pending_q[node][vc][0].serial);
        order_q[node][pending_q[node][vc][0].dst][vc].push_back(pending_q[node][vc][0].serial);
        void'(pending_q[node][vc].pop_front());
        up_credit[node][vc]--;
      end
    end
    node_rtr_flit <= flit_next;

    // Starvation watchdog on the oldest flit in the mesh
    if (cycle % 256 == 0) begin
      foreach (outstanding[serial_key]) begin
        if (cycle > outstanding[serial_key].inject_cycle + STARVE_LIMIT) begin
          fail($sformatf("flit %0d (%0d to %0d vc%0d) in the mesh for over %0d cycles",
                         serial_key, outstanding[serial_key].src, outstanding[serial_key].dst,
                         outstanding[serial_key].flit.vc, STARVE_LIMIT));
          break;
        end
      end
    end

    cycle++;
  endfunction

  bit running;
  always @(posedge clk_noc) begin
    if (running) begin
      step();
    end else begin
      node_rtr_flit   <= '0;
      node_rtr_credit <= '0;
    end
  end

  // Stimulus changes between steps, on the falling edge
  task automatic tick();
    @(negedge clk_noc);
  endtask

  function automatic int unsigned pending_total();
    int unsigned total = 0;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        total += pending_q[node][channel].size();
      end
    end
    return total;
  endfunction

  // Wait until every queued flit has been ejected, then check every credit is back
  task automatic drain_and_check();
    int unsigned start = cycle;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        eject_hold[node][channel] = 1'b0;
      end
    end
    while ((pending_total() != 0 || outstanding.size() != 0) && cycle < start + DRAIN_LIMIT) begin
      tick();
    end
    if (pending_total() != 0 || outstanding.size() != 0) begin
      fail($sformatf("drain: %0d flits queued and %0d in the mesh after %0d cycles",
                     pending_total(), outstanding.size(), DRAIN_LIMIT));
    end
    repeat (60) tick();
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (up_credit[node][channel] != VC_DEPTH) begin
          fail($sformatf("node %0d vc%0d: %0d of %0d injection credits back after drain", node,
                         channel, up_credit[node][channel], VC_DEPTH));
        end
        if (open_packet[node][channel] >= 0) begin
          fail($sformatf("node %0d vc%0d: packet %0d has no tail", node, channel,
                         open_packet[node][channel]));
        end
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (buffer_q[node][port][channel].size() != 0) begin
            fail($sformatf("router %0d %s vc%0d still holds %0d flits after drain", node,
                           dir_name(port), channel, buffer_q[node][port][channel].size()));
          end
        end
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (link_open[node][dir][channel] >= 0) begin
            fail($sformatf("router %0d %s link vc%0d: packet %0d has no tail", node, dir_name(dir),
                           channel, link_open[node][dir][channel]));
          end
        end
      end
    end
  endtask

  task automatic reset_mesh(bit offer_first);
    running = 1'b0;
    rst_noc_n = 1'b0;
    regs_rtr_cfg = '0;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'($urandom_range(32, 4));
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'($urandom_range(64, 8));
    outstanding.delete();
    eject_cycle_q.delete();
    where_node.delete();
    where_port.delete();
    head_passed.delete();
    first_length.delete();
    write_cycle.delete();
    source_write_cycle.delete();
    enter_cycle.delete();
    first_request.delete();
    depart_cycle.delete();
    feed_q.delete();
    overtakes.delete();
    claims.delete();
    head_inject.delete();
    delivery_limit.delete();
    victim_serial = -1;
    victim_packet = -1;
    victim_done = -1;
    history_valid = 1'b0;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned dst = 0; dst < NUM_NODES; dst++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          order_q[node][dst][channel].delete();
        end
      end
    end
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      send_rate[node] = 100;
      release_delay_max[node] = 0;
      injected[node] = -1;
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        up_credit[node][channel] = VC_DEPTH;
        sink_count[node][channel] = 0;
        tails_at[node][channel] = 0;
        last_release[node][channel] = 0;
        received[node][channel] = 0;
        open_packet[node][channel] = -1;
        eject_hold[node][channel] = 1'b0;
        eject_period[node][channel] = 1;
        pending_q[node][channel].delete();
        release_q[node][channel].delete();
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          buffer_q[node][port][channel].delete();
        end
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          reserve_used[node][dir][channel] = 1'b0;
          link_open[node][dir][channel] = -1;
          link_open_prev[node][dir][channel] = -1;
          vc_taken_by[node][dir][channel] = -1;
          credit_used[node][dir][channel] = 0;
          credit_free_prev[node][dir][channel] = MESH_SLOTS;
          credit_returned_prev[node][dir][channel] = 0;
          crossings[node][dir][channel] = 0;
          passed_at[node][dir][channel] = 0;
        end
      end
    end
    repeat (5) begin
      @(negedge clk_noc);
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        if (rtr_node_flit[node].valid !== 1'b0 || rtr_node_credit[node] !== '0) begin
          fail($sformatf("node %0d local port sends a flit or credit in reset", node));
        end
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (probe_flit[node][dir].valid !== 1'b0 || probe_ssr[node][dir].valid !== 1'b0 ||
              probe_token[node][dir] !== '0) begin
            fail($sformatf("router %0d %s link drives a flit, request or token in reset", node,
                           dir_name(dir)));
          end
        end
      end
    end

    // Queue a packet on every node and VC, so the first cycle after reset carries flits
    if (offer_first) begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          make_packet(node, channel, $urandom_range(NUM_NODES - 1, 0),
                      $urandom_range(MAX_DATA_FLITS + 1, 1));
        end
      end
    end
    rst_noc_n = 1'b1;
    running   = 1'b1;

    // Check the first cycle after a reset in mid-traffic, before its closing edge
    if (offer_first) begin
      #1;
      check_quiet("in the first cycle after reset");
    end
    repeat (2) tick();
  endtask

  // Nothing may leave a router: no flit, setup request, hint, credit or token
  function automatic void check_quiet(string when);
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      if (rtr_node_flit[node].valid !== 1'b0 || rtr_node_credit[node] !== '0) begin
        fail($sformatf("router %0d sends a flit or credit to its node %s", node, when));
      end
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        if (probe_flit[node][dir].valid !== 1'b0 || probe_ssr[node][dir].valid !== 1'b0 ||
            probe_hint[node][dir].valid !== 1'b0) begin
          fail($sformatf("router %0d %s link drives a flit, request or hint %s", node,
                         dir_name(dir), when));
        end
        if (probe_token[node][dir] !== '0 || probe_credit[node][dir] !== '0) begin
          fail($sformatf("router %0d %s input returns a credit or token %s", node, dir_name(dir),
                         when));
        end
      end
      if (probe_credit[node][PORT_LOCAL] !== '0) begin
        fail($sformatf("router %0d returns a credit to its node %s", node, when));
      end
    end
  endfunction

  // Random packets between random nodes with random ejection backpressure
  task automatic random_traffic(int unsigned packet_budget, int unsigned cycle_limit);
    int unsigned phase_end = 0;
    int unsigned start = cycle;
    int unsigned gen_rate[NUM_NODES];
    while (packet_count < packet_budget && cycle < start + cycle_limit) begin
      if (cycle >= phase_end) begin
        phase_end = cycle + $urandom_range(800, 300);
        for (int unsigned node = 0; node < NUM_NODES; node++) begin
          send_rate[node] = $urandom_range(100, 20);
          gen_rate[node]  = $urandom_range(3, 0) == 0 ? 100 : $urandom_range(40, 2);
          case ($urandom_range(3, 0))
            0: release_delay_max[node] = 0;
            1: release_delay_max[node] = 3;
            2: release_delay_max[node] = 10;
            default: release_delay_max[node] = 25;
          endcase
        end
      end
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          if (pending_q[node][channel].size() < 2 && packet_count < packet_budget &&
              $urandom_range(99, 0) < gen_rate[node]) begin
            make_packet(node, channel, $urandom_range(NUM_NODES - 1, 0),
                        $urandom_range(MAX_DATA_FLITS + 1, 1));
          end
        end
      end
      if (cycle % 1000 == 0) begin
        $display("%s: cycle %0d, %0d packets queued, %0d flits delivered", case_name, cycle,
                 packet_count, delivered_count);
      end
      tick();
    end
  endtask

  task automatic report_bypass();
    if (BYPASS) begin
      $display("%s: %0d links crossed in bypass, %0d flits cut short (%0d onto the last free slot)",
               case_name, seen_bypass_links, seen_cut, seen_cut_last_slot);
    end
  endtask

  task automatic run_random(int unsigned packet_budget);
    int unsigned start = cycle;
    random_traffic(packet_budget, 100000);
    drain_and_check();
    $display("%s: %0d packets, %0d flits delivered in %0d cycles", case_name, packet_count,
             delivered_count, cycle - start);
    report_bypass();
    if (BYPASS && (MESH_X > 2 || MESH_Y > 2) && seen_bypass_links == 0) begin
      fail("no flit crossed a router in bypass");
    end
  endtask

  // Case: reset in mid-traffic while a flit crosses a link, then traffic from the first cycle
  // after reset
  task automatic run_reset();
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned ATTEMPTS = 200;
    int unsigned attempts;
    bit moving;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      random_traffic(packet_count + 300, 200 + $urandom_range(200, 0));

      // Assert reset inside a traversal cycle, before the edge that would close it
      attempts = 0;
      do begin
        #($urandom_range(4, 1));
        moving = flits_on_links() != 0;
        if (!moving) tick();
        attempts++;
      end while (!moving && attempts < ATTEMPTS);
      if (!moving) fail($sformatf("reset %0d: no flit crossed a link in %0d cycles", round, ATTEMPTS));
      $display("%s: reset %0d with %0d flits in the mesh, %0d of them on a link", case_name, round,
               outstanding.size(), flits_on_links());
      reset_mesh(1'b1);
    end
    run_random(packet_count + 600);
  endtask

  function automatic int unsigned flits_on_links();
    int unsigned count = 0;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      count += int'(rtr_node_flit[node].valid === 1'b1);
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        count += int'(probe_flit[node][dir].valid === 1'b1);
      end
    end
    return count;
  endfunction


  // Case: one VC streams from the west end to the east end of the row
  task automatic run_chain_stream();
    localparam int unsigned STREAM_FLITS = 300;
    localparam int unsigned WARM_UP_FLITS = 40;
    localparam int unsigned MEASURED_FLITS = 240;
    int unsigned first;
    int unsigned last;
    real rate;
    for (int unsigned index = 0; index < STREAM_FLITS / (MAX_DATA_FLITS + 1); index++) begin
      make_packet(0, VC_BULK_RSP, MESH_X - 1, MAX_DATA_FLITS + 1);
    end
    drain_and_check();
    if (eject_cycle_q.size() < WARM_UP_FLITS + MEASURED_FLITS) begin
      fail($sformatf("only %0d flits ejected", eject_cycle_q.size()));
    end else begin
      first = eject_cycle_q[WARM_UP_FLITS];
      last  = eject_cycle_q[WARM_UP_FLITS+MEASURED_FLITS-1];
      rate  = real'(MEASURED_FLITS - 1) / real'(last - first);
      $display("chain_stream: %0d flits in %0d cycles after warm-up (target 1 flit per cycle)",
               MEASURED_FLITS, last - first + 1);
      $display("FIGURE row_stream_flits_per_cycle %0.3f", rate);
      if (last - first != MEASURED_FLITS - 1) begin
        fail($sformatf("stream rate %0.3f flits per cycle, expected 1.0", rate));
      end
    end
    report_bypass();
  endtask

  // Case: one flit corner to corner on an empty mesh. Both builds count from the end of the
  // cycle in which the source router writes the flit from its node to the end of the cycle in
  // which the destination router writes it.
  task automatic run_zero_load();
    localparam int unsigned LIMIT_MIN = 20;
    localparam int unsigned LIMIT_DEFAULT = 8;
    int unsigned limit = (HOP_LIMIT == 1) ? LIMIT_MIN : LIMIT_DEFAULT;
    int unsigned serial;
    int unsigned latency;
    repeat (10) tick();
    serial = serial_count;
    make_packet(0, VC_LAT_REQ, NUM_NODES - 1, 1);
    drain_and_check();
    if (first_request.exists(serial)) begin
      $display("zero_load_6x6: injected in cycle %0d, first setup request in cycle %0d",
               last_inject_cycle, first_request[serial]);
    end else if (BYPASS) begin
      fail("the source router drove no setup request for the flit");
    end

    // Check both writes were seen
    if (!source_write_cycle.exists(serial)) begin
      fail("the source router never wrote the flit from its node");
    end else if (eject_cycle_q.size() != 1 || !write_cycle.exists(serial)) begin
      fail($sformatf("%0d flits ejected, expected one written at node %0d", eject_cycle_q.size(),
                     NUM_NODES - 1));
    end else begin
      latency = write_cycle[serial] - source_write_cycle[serial];
      $display("zero_load_6x6: written at node 0 in cycle %0d and at node %0d in cycle %0d (target %0d)",
               source_write_cycle[serial], NUM_NODES - 1, write_cycle[serial], limit);
      $display("FIGURE zero_load_corner_to_corner %0d", latency);
      if (latency > limit) begin
        fail($sformatf("zero-load latency %0d cycles exceeds %0d", latency, limit));
      end
    end
  endtask

  // Keep the directed sources busy, two packets deep per node and VC
  function automatic void add_feed(int unsigned node, int unsigned vc, int unsigned dst_a,
                                   int unsigned dst_b, int unsigned length,
                                   int unsigned urgency = 0, int unsigned gap = 0);
    feed_t feed;
    feed.node = node;
    feed.vc = vc;
    feed.dst_a = dst_a;
    feed.dst_b = dst_b;
    feed.length = length;
    feed.urgency = urgency;
    feed.gap = gap;
    feed.idle = 0;
    feed_q.push_back(feed);
  endfunction

  task automatic run_feeds(int unsigned cycles);
    run_feeds_keep(cycles);
    feed_q.delete();
  endtask

  task automatic run_feeds_keep(int unsigned cycles);
    int unsigned start = cycle;
    while (cycle < start + cycles) begin
      foreach (feed_q[index]) begin
        if (feed_q[index].gap != 0) begin
          // Leave gap idle cycles between the tail of one packet and the head of the next
          if (pending_q[feed_q[index].node][feed_q[index].vc].size() != 0) begin
            feed_q[index].idle = 0;
            continue;
          end
          if (feed_q[index].idle < feed_q[index].gap) begin
            feed_q[index].idle++;
            continue;
          end
          feed_q[index].idle = 0;
        end else if (pending_q[feed_q[index].node][feed_q[index].vc].size() >= 2) begin
          continue;
        end
        make_packet(feed_q[index].node, feed_q[index].vc,
                    $urandom_range(1, 0) ? feed_q[index].dst_a : feed_q[index].dst_b,
                    feed_q[index].length, feed_q[index].urgency);
      end
      tick();
    end
  endtask

  function automatic void set_thresholds(int unsigned latency, int unsigned bulk);
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(latency);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(bulk);
  endfunction

  function automatic void hold_ejection(int unsigned node, int unsigned vc, int unsigned period);
    eject_hold[node][vc] = 1'b1;
    eject_period[node][vc] = period;
  endfunction

  // Send one flit per VC from a node along row 0 on the drained mesh, and check that it crosses
  // every router up to its planned stop in its first traversal, so every landing token is back
  task automatic probe_bypass(int unsigned src, int unsigned dst);
    int unsigned serial;
    int unsigned planned = planned_hops(src, xy_port(src, dst), dst);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      serial = serial_count;
      make_packet(src, vc, dst, 1);
      drain_and_check();
      if (!first_length.exists(serial)) begin
        fail($sformatf("probe flit %0d on vc%0d left no trace", serial, vc));
      end else if (first_length[serial] != planned) begin
        fail($sformatf("probe flit on vc%0d crossed %0d links from router %0d, planned %0d", vc,
                       first_length[serial], src, planned));
      end
    end
    $display("%s: probe flits from %0d to %0d crossed %0d links in one cycle on every VC",
             case_name, src, dst, planned);
  endtask

  function automatic void expect_seen(string what, int unsigned count);
    $display("%s: %s: %0d occurrences", case_name, what, count);
    if (count == 0) fail($sformatf("scenario never occurred: %s", what));
  endfunction

  // Fail a case whose stimulus reaches its scenario fewer times than it was written for
  function automatic void expect_count(string what, int unsigned count, int unsigned minimum);
    $display("%s: %s: %0d occurrences, minimum %0d", case_name, what, count, minimum);
    if (count < minimum) begin
      fail($sformatf("scenario occurred %0d times, minimum %0d: %s", count, minimum, what));
    end
  endfunction

  // Case: an aged setup request from farther away against a nearer one. Router 0 sends a bulk
  // flit to router 3 every few cycles, which ages against router 0's latency flits to node 1 that
  // wait for node 1's slow ejection, and router 1 offers latency flits to router 3 that never age.
  task automatic run_corner_farther_aged();
    set_thresholds(NEVER_AGED, 0);
    send_rate[1] = 50;
    hold_ejection(1, VC_LAT_REQ, 2);
    add_feed(0, VC_LAT_REQ, 1, 1, 1);
    add_feed(1, VC_LAT_RSP, MESH_X - 1, MESH_X - 1, 1);
    for (int unsigned index = 0; index < 60; index++) begin
      make_packet(0, VC_BULK_REQ, MESH_X - 1, 1);
      run_feeds_keep(25);
    end
    feed_q.delete();
    drain_and_check();
    expect_seen("aged request outranks a nearer request", seen_far_aged);
    expect_seen("aged request from farther carried on the link", seen_far_aged_carried);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: a passing flit cut short onto the last free slot, the landing slot
  task automatic run_corner_cut_last_slot();
    set_thresholds(NEVER_AGED, NEVER_AGED);
    hold_ejection(1, VC_BULK_REQ, 12);
    add_feed(0, VC_BULK_REQ, 1, MESH_X - 1, 1);
    run_feeds(800);
    drain_and_check();
    expect_seen("flit cut short onto the last free slot", seen_cut_last_slot);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Row 0 of a larger mesh: router 1 ages its flits against those router 0 sends through it, and
  // router 2 holds flits on VC 2 for its own node, so an aged flit from router 1 stops there
  // while the latency-class local winner of router 2 turns north at router 3.
  task automatic stop_at_router_2(int unsigned aged_dst);
    set_thresholds(NEVER_AGED, 0);
    hold_ejection(2, VC_BULK_REQ, 10);
    add_feed(0, VC_BULK_RSP, 2, 3, 1);
    add_feed(1, VC_BULK_REQ, 2, aged_dst, 1);
    add_feed(2, VC_LAT_REQ, MESH_X + 3, MESH_X + 3, 1);
    run_feeds(1000);
    drain_and_check();
  endtask

  // Case: a granted link left unused because a turning flit stopped early
  task automatic run_corner_unused_grant_turn();
    stop_at_router_2(MESH_X + 4);
    expect_seen("grant of a passing top request left unused", seen_unused_grant);
    expect_seen("unused grant for a flit that turns at its planned stop", seen_unused_grant_turn);
    probe_bypass(0, HOP_LIMIT);
  endtask

  // Case: a granted link left unused because the flit stopped early before its turn. Router 0
  // sends single flits to node 1, whose ejection is slow, and to the last node of row 1. Those
  // for row 1 are cut short at router 1 behind the flits for node 1, while router 2 has granted
  // them its east link toward router 3, where they turn.
  task automatic run_corner_unused_grant_cut();
    set_thresholds(NEVER_AGED, NEVER_AGED);
    hold_ejection(1, VC_BULK_REQ, 12);
    add_feed(0, VC_BULK_REQ, 1, 2 * MESH_X - 1, 1);
    run_feeds(800);
    drain_and_check();
    expect_seen("grant of a passing top request left unused", seen_unused_grant);
    expect_seen("unused grant for a flit that turns at its planned stop", seen_unused_grant_turn);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: review S1, the aged top request stopped by its own router, the turning local winner
  // below it not promoted
  task automatic run_s1_top_stopped_local();
    stop_at_router_2(4);
    expect_seen("aged top request stopped for a buffered flit", seen_aged_stop_buffer);
    expect_seen("lower request that turns at the next router not promoted", seen_not_promoted_turn);
    probe_bypass(0, HOP_LIMIT);
  endtask

  // Case: naive promotion. Router 2 sends a packet on VC 0 one body flit every few cycles, so it
  // holds its output VC while router 1 offers a head on VC 0 that passes router 2. Router 0
  // streams urgent flits on VC 0 to router 2, and those that router 1 stops compete with the
  // head for router 1's east output. The head loses once, so it is aged, and its offset to the
  // body flits is swept.
  task automatic run_ce_naive_promotion();
    localparam int unsigned BODY_GAP = 6;
    flit_rec_t body_q[$];
    set_thresholds(0, NEVER_AGED);
    add_feed(0, VC_LAT_REQ, 2, 2, 1, 3);
    for (int unsigned trial = 0; trial < 40; trial++) begin
      make_packet(2, VC_LAT_REQ, 3, MAX_DATA_FLITS + 1);
      while (pending_q[2][VC_LAT_REQ].size() > 1) begin
        body_q.push_front(pending_q[2][VC_LAT_REQ].pop_back());
      end
      for (int unsigned body = 0; body < MAX_DATA_FLITS; body++) begin
        run_feeds_keep(BODY_GAP - trial % BODY_GAP);
        make_packet(1, VC_LAT_REQ, 3, 1);
        run_feeds_keep(trial % BODY_GAP);
        pending_q[2][VC_LAT_REQ].push_back(body_q.pop_front());
      end
      run_feeds_keep(20);
    end
    feed_q.delete();
    drain_and_check();
    expect_seen("aged head above a body flit on the same VC, link left idle", seen_naive);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: the top request lost the incoming link to a flit that stops here. Router 3 streams
  // latency flits to router 5, which never age. Router 0 sends a burst of latency flits to router
  // 3, and their hints keep the non-aged bulk flits of routers 1 and 2 out of allocation. A bulk
  // flit from router 1 to router 4 and one from router 2 to router 3 are written in the same cycle
  // of the burst, so both lose the same cycles and become aged candidates in the same cycle. The
  // aged request of router 2 outranks that of router 1 on router 2's link, and the one of router
  // 1 outranks router 3's own latency request on router 3's link (row 0 of the mesh).
  task automatic run_ce_lost_upstream();
    localparam int unsigned MINIMUM = 10;
    localparam int unsigned BURST = 6;
    localparam int unsigned OFFSETS = 8;
    localparam int unsigned ROUNDS = 4;
    int unsigned seen_start;
    set_thresholds(NEVER_AGED, 0);
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      seen_start = seen_lost_upstream;
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        add_feed(3, VC_LAT_RSP, 5, 5, 1);
        run_feeds_keep(10);
        for (int unsigned index = 0; index < BURST; index++) make_packet(0, VC_LAT_REQ, 3, 1);
        run_feeds_keep(offset);
        make_packet(1, VC_BULK_REQ, 4, 1);
        make_packet(2, VC_BULK_RSP, 3, 1);
        run_feeds(20);
        drain_and_check();
      end
      $display("%s: bulk flits %0d cycles into the burst: %0d times lost upstream", case_name,
               offset, seen_lost_upstream - seen_start);
    end
    expect_count("top request lost upstream with a local winner below it", seen_lost_upstream,
                 MINIMUM);
    expect_count("aged top request lost upstream to an aged local winner",
                 seen_lost_upstream_aged, MINIMUM);
    probe_bypass(0, HOP_LIMIT);
  endtask

  // Case: aged flit stopped for a local reason, a buffered flit and then a missing landing token
  // (row 0 of a larger mesh)
  task automatic run_ce_aged_local_stop();
    $display("%s: router 2 holds a flit on the aged flit's VC", case_name);
    stop_at_router_2(4);
    $display("%s: router 2 waits for its landing token of router 3", case_name);

    // Fill node 3's ejection buffer and leave one flit waiting at router 3. A flit of router 2
    // that plans to pass router 3 is then cut short there, so router 2 has no landing token of
    // router 3 for the round. Router 1's flits age against latency flits from the same input,
    // which start first and wait for node 2's slow ejection, and plan to pass routers 2 and 3, so
    // the first one is stopped at router 2 for the token alone.
    for (int unsigned round = 0; round < 6; round++) begin
      set_thresholds(NEVER_AGED, 0);
      hold_ejection(3, VC_BULK_REQ, DRAIN_LIMIT);
      hold_ejection(2, VC_LAT_RSP, 2);
      for (int unsigned index = 0; index <= EJECT_DEPTH; index++) begin
        make_packet(2, VC_BULK_REQ, 3, 1);
      end
      make_packet(2, VC_BULK_REQ, 5, 1);
      add_feed(1, VC_LAT_RSP, 2, 2, 1);
      run_feeds_keep(40);
      add_feed(1, VC_BULK_REQ, 4, 5, 1);
      add_feed(2, VC_LAT_REQ, 3, 3, 1);
      run_feeds(150);
      drain_and_check();
    end
    expect_seen("aged top request not promoted past", seen_not_promoted);
    expect_seen("aged top request stopped for a buffered flit", seen_aged_stop_buffer);
    expect_seen("aged top request stopped for want of the landing token", seen_aged_stop_token);
    probe_bypass(0, HOP_LIMIT);
  endtask

  // Case: landing token given back twice, row 0 of five routers or more
  task automatic run_ce_token_twice();
    set_thresholds(NEVER_AGED, NEVER_AGED);
    $display("%s: flits from router 0 to router 4 stop at router 1", case_name);
    hold_ejection(1, VC_BULK_REQ, 10);
    add_feed(0, VC_BULK_REQ, 1, 4, 1);
    run_feeds(800);
    drain_and_check();
    expect_seen("landing token returned for a flit that stopped upstream", seen_token_unused);

    // A second token at router 2 would let two flits onto router 3's landing slot
    $display("%s: router 2 cuts flits short at router 3", case_name);
    hold_ejection(3, VC_BULK_REQ, 10);
    add_feed(2, VC_BULK_REQ, 3, 4, 1);
    add_feed(0, VC_BULK_REQ, 1, 4, 1);
    run_feeds(800);
    drain_and_check();
    expect_seen("flit cut short at router 3", seen_cut);
    probe_bypass(0, 4);
  endtask

  // Case: review R2, body flits cut short where their head passed
  task automatic run_r2_body_cut();
    set_thresholds(NEVER_AGED, NEVER_AGED);
    send_rate[0] = 50;
    send_rate[1] = 40;
    add_feed(0, VC_BULK_REQ, MESH_X - 1, MESH_X - 1, MAX_DATA_FLITS + 1);
    add_feed(1, VC_LAT_REQ, 2, MESH_X - 1, 1);
    run_feeds(3000);
    drain_and_check();
    expect_seen("body flit cut short at a router its head passed", seen_body_cut);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Queue two packets, the second one offset cycles after the first, or before it when negative
  task automatic offset_pair(int unsigned first_node, int unsigned first_vc,
                             int unsigned first_dst, int unsigned first_length,
                             int unsigned second_node, int unsigned second_vc,
                             int unsigned second_dst, int unsigned second_length, int offset);
    if (offset < 0) begin
      make_packet(second_node, second_vc, second_dst, second_length);
      repeat (-offset) tick();
      make_packet(first_node, first_vc, first_dst, first_length);
    end else begin
      make_packet(first_node, first_vc, first_dst, first_length);
      repeat (offset) tick();
      make_packet(second_node, second_vc, second_dst, second_length);
    end
  endtask

  // Hold node 2's ejection of one VC and fill the path from router 0 with single flits, so that
  // router 1 keeps about one east credit for router 2. Then packets from router 0 and node 1 to
  // router 2 meet at router 1, the second one offset cycles after the first (before it when
  // negative). Every fill runs with every offset, each from a drained row.
  task automatic fill_then_meet(int unsigned vc, int unsigned fill_first, int unsigned fill_last,
                                int unsigned length, int unsigned settle, ref int unsigned seen);
    int unsigned seen_start = seen;
    for (int unsigned fill = fill_first; fill <= fill_last; fill++) begin
      for (int offset = -1; offset <= 2; offset++) begin
        hold_ejection(2, vc, DRAIN_LIMIT);
        for (int unsigned index = 0; index < fill; index++) make_packet(0, vc, 2, 1);
        repeat (30) tick();
        offset_pair(0, vc, 2, length, 1, vc, 2, length, offset);
        repeat (settle) tick();
        drain_and_check();
      end
    end
    $display("%s: vc%0d, packets of %0d, %0d to %0d filling flits: %0d occurrences", case_name,
             vc, length, fill_first, fill_last, seen - seen_start);
  endtask

  // Case: a passing flit takes the last credit that allocation counted for a local candidate.
  // A local flit that joins allocation just before the passing flit takes the last credit must
  // send no request.
  task automatic run_pipe_credit_taken();
    localparam int unsigned MINIMUM = 10;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned length = 1; length <= 3; length++) begin
        fill_then_meet(vc, 4, 6, length, 30, seen_credit_taken);
      end
    end
    expect_count("candidate whose last credit a passing flit took in the cycle before its setup",
                 seen_credit_taken, MINIMUM);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: a passing head claims the output VC that allocation saw free for a local head. Router 0
  // and node 1 send packets to router 3 on one VC around the same cycle.
  task automatic run_pipe_vc_taken();
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int offset = -1; offset <= 3; offset++) begin
        offset_pair(0, vc, MESH_X - 1, 3, 1, vc, MESH_X - 1, 3, offset);
        repeat (20) tick();
        drain_and_check();
      end
    end
    expect_seen("local head whose output VC a passing head claimed in the cycle before its setup",
                seen_vc_taken);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: the output VC forecast deadlock that the bypass model found. Two-flit packets meet at
  // router 1, so a passing head claims router 1's east VC in the cycle in which router 1
  // allocates its own head, and the passing body flit is cut short at router 1. Both packets must
  // still be delivered once node 2 ejects again.
  task automatic run_pipe_forecast_lock();
    localparam int unsigned MINIMUM = 10;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned length = 2; length <= MAX_DATA_FLITS + 1; length++) begin
        fill_then_meet(vc, 3, 6, length, 40, seen_forecast_lock);
      end
    end
    expect_count("local head offered as a passing head claimed its output VC, then the passing body flit cut short there",
                 seen_forecast_lock, MINIMUM);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: router 1 sends bulk packets to router 3, and its tail is outranked by aged latency
  // flits of router 0, which age against router 0's urgent latency flits for node 1, whose
  // ejection is slow. Bulk heads from router 0 wait at router 1 for the same output VC, so
  // allocation offers one behind the tail. The head must not send a request while the tail's
  // packet still holds the output VC.
  task automatic run_pipe_tail_outranked();
    set_thresholds(0, NEVER_AGED);
    send_rate[1] = 60;
    hold_ejection(1, VC_LAT_REQ, 2);
    add_feed(1, VC_BULK_REQ, MESH_X - 1, MESH_X - 1, 3);
    add_feed(0, VC_BULK_REQ, MESH_X - 1, MESH_X - 1, 2);
    add_feed(0, VC_LAT_RSP, MESH_X - 1, MESH_X - 1, 1);
    add_feed(0, VC_LAT_REQ, 1, 1, 1, 3);
    run_feeds(3000);
    drain_and_check();
    expect_seen("tail outranked by an aged passing request with a new head behind it",
                seen_tail_outranked);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: router 0 sends flits on VC 2 to router 2, and router 1 cuts them short because its
  // west buffer holds flits for node 1, which ejects slowly. Router 2 expects each one and
  // allocates it as a landing flit, but none arrives, so it must send no request for it.
  task automatic run_pipe_landing_missing();
    set_thresholds(NEVER_AGED, 0);
    hold_ejection(1, VC_BULK_REQ, 10);
    add_feed(0, VC_BULK_REQ, 1, 2, 1);
    add_feed(0, VC_LAT_RSP, MESH_X - 1, MESH_X - 1, 1);
    run_feeds(3000);
    drain_and_check();
    expect_seen("landing flit expected at an empty VC that never arrived", seen_landing_missing);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: packets from (0,0) to (2,1) turn north at (2,0). Node (2,1) stops ejecting, and single
  // flits fill the path until (2,0) has about one credit left for (1,0). A packet then follows, so
  // its head can pass (1,0) on the last credit and its body flit is cut short at (1,0). The body
  // flit must follow its head north at (2,0), never east to (3,0).
  task automatic run_pipe_body_turn();
    localparam int unsigned MINIMUM = 10;
    int unsigned dst = MESH_X + 2;
    int unsigned seen_start;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned length = 2; length <= MAX_DATA_FLITS + 1; length++) begin
        seen_start = seen_body_turn;
        for (int unsigned fill = 6; fill <= 9; fill++) begin
          hold_ejection(dst, vc, DRAIN_LIMIT);
          for (int unsigned index = 0; index < fill; index++) make_packet(0, vc, dst, 1);
          repeat (40) tick();
          make_packet(0, vc, dst, length);
          repeat (30) tick();
          drain_and_check();
        end
        $display("%s: vc%0d, packets of %0d: %0d occurrences", case_name, vc, length,
                 seen_body_turn - seen_start);
      end
    end
    expect_count("body flit cut short where its head passed, before the packet turns",
                 seen_body_turn, MINIMUM);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: class order beside a credit-pending stream. Node 0 streams single flits on VC 0 to
  // node 3, one per cycle on three credits, and they turn north at router 1. Node 1 keeps
  // non-aged bulk flits for node 3 with credits of their own. Latency comes before bulk, and a stream whose credit
  // return is due ranks as a holder, so every north cycle of router 1 goes to the stream.
  task automatic run_pipe_class_pending();
    localparam int unsigned STREAM_FLITS = 400;
    localparam int unsigned WARM_UP = 60;
    localparam int unsigned WINDOW = 240;
    int unsigned latency_base;
    int unsigned bulk_base;
    int unsigned latency_flits;
    int unsigned bulk_flits;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned index = 0; index < STREAM_FLITS; index++) begin
      make_packet(0, VC_LAT_REQ, 3, 1);
    end
    add_feed(1, VC_BULK_REQ, 3, 3, 1);
    run_feeds_keep(WARM_UP);
    latency_base = crossings[1][PORT_NORTH][VC_LAT_REQ];
    bulk_base = crossings[1][PORT_NORTH][VC_BULK_REQ];
    run_feeds_keep(WINDOW);
    latency_flits = crossings[1][PORT_NORTH][VC_LAT_REQ] - latency_base;
    bulk_flits = crossings[1][PORT_NORTH][VC_BULK_REQ] - bulk_base;
    feed_q.delete();
    drain_and_check();
    $display("%s: router 1 north link in %0d cycles: %0d latency flits, %0d bulk flits (expected %0d and 0)",
             case_name, WINDOW, latency_flits, bulk_flits, WINDOW);
    $display("FIGURE class_pending_latency_share %0.3f", real'(latency_flits) / real'(WINDOW));
    if (latency_flits != WINDOW || bulk_flits != 0) begin
      fail($sformatf("latency stream kept %0d of %0d cycles beside a non-aged bulk flit",
                     latency_flits, WINDOW));
    end
  endtask

  // Head-of-line limits of the router design: the claim limit C, and the aging thresholds of
  // the starvation cases (those of the router testbench)
  localparam int unsigned AGED_CLAIMS = NUM_PORTS - 1;
  localparam int unsigned CREDIT_LOOP = 3;
  localparam int unsigned ZERO_LOAD_LIMIT = 20;
  localparam int unsigned LATENCY_THRESHOLD = 4;
  localparam int unsigned BULK_THRESHOLD = 8;
  localparam int unsigned STREAM_WARM_UP = 30;
  localparam int unsigned STARVE_OFFSETS = 4;
  localparam int unsigned STARVE_FACTOR = 3;

  function automatic int unsigned threshold_of(int unsigned vc);
    return regs_rtr_cfg.aging_threshold[class_of_vc(vc_t'(vc))];
  endfunction

  // Lost cycles in one window of unbroken eligibility: T(c) + 43, or T(c) + 21 at hop limit 1
  function automatic int unsigned window_bound(int unsigned vc);
    return threshold_of(vc) + (BYPASS ? 2 * (NUM_PORTS * NUM_VCS + 1) + 1 :
                                        NUM_PORTS * NUM_VCS + 1);
  endfunction

  // Claims of a waiting head's output VC by other heads. Each one before the head is aged costs
  // it a lost cycle, of which it has T(c) + 1, and C more follow once it is aged. One more covers
  // a claim registered in the setup cycle in which the wait began.
  function automatic int unsigned claim_bound(int unsigned vc);
    return threshold_of(vc) + 1 + AGED_CLAIMS + 1;
  endfunction

  // Other heads, single flits included, that leave ahead of a waiting head. Each is a lost cycle:
  // T(c) + 1 before aging, then one window before each of the C claims and one after the last.
  function automatic int unsigned overtake_bound(int unsigned vc);
    return threshold_of(vc) + 1 + (AGED_CLAIMS + 1) * window_bound(vc) + 1;
  endfunction

  // Cycles a head can wait at one router: its lost cycles, and the cycles in which a claiming
  // packet holds the output VC. Every flit of that packet is granted within N(c) of its credit at
  // each router it stops at, and with free ejection a credit comes back within the credit loop.
  function automatic int unsigned wait_bound(int unsigned vc);
    return overtake_bound(vc) + claim_bound(vc) * stream_length_max * stream_routers *
        (window_bound(vc) + 1 + CREDIT_LOOP);
  endfunction

  function automatic int unsigned path_routers(int unsigned src, int unsigned dst);
    int x_hops = int'(src % MESH_X) - int'(dst % MESH_X);
    int y_hops = int'(src / MESH_X) - int'(dst / MESH_X);
    return ((x_hops < 0) ? -x_hops : x_hops) + ((y_hops < 0) ? -y_hops : y_hops) + 1;
  endfunction

  // Injection to delivery of a packet that can wait at every router of its path
  function automatic int unsigned delivery_bound(int unsigned src, int unsigned dst,
                                                 int unsigned vc, int unsigned length);
    return ZERO_LOAD_LIMIT + path_routers(src, dst) *
        (wait_bound(vc) + length * (window_bound(vc) + 1 + CREDIT_LOOP));
  endfunction

  // Count heads of other packets that leave on the output and VC that a front head waits for
  function automatic void watch_overtakes();
    int unsigned serial;
    foreach (chain_q[index]) begin
      for (int unsigned step = 0; step < chain_q[index].length; step++) begin
        note_overtake(advance(chain_q[index].start, chain_q[index].dir, step), chain_q[index].dir,
                      chain_q[index].serial);
      end
    end
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      if (rtr_node_flit[node].valid !== 1'b1) continue;
      serial = rtr_node_flit[node].flit.payload[SERIAL_LSB+:SERIAL_W];
      if (outstanding.exists(serial)) note_overtake(node, PORT_LOCAL, serial);
    end
  endfunction

  function automatic void note_overtake(int unsigned node, int unsigned out, int unsigned serial);
    flit_rec_t record = outstanding[serial];
    flit_rec_t waiter;
    int unsigned vc = record.flit.vc;
    int unsigned waiting;
    if (!record.flit.head) return;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (buffer_q[node][port][vc].size() == 0) continue;
      waiting = buffer_q[node][port][vc][0];
      waiter = outstanding[waiting];
      if (!waiter.flit.head || xy_port(node, waiter.dst) != out) continue;

      // Close the wait of the head that leaves
      if (waiting == serial) begin
        close_wait(waiting);
        continue;
      end

      // Count a claim decided in or after the waiting head's first setup cycle
      if (cycle <= first_setup(waiting, port)) continue;
      if (!overtakes.exists(waiting)) begin
        overtakes[waiting] = 0;
        claims[waiting] = 0;
      end
      overtakes[waiting]++;
      if (!record.flit.tail) claims[waiting]++;
      if (trace) begin
        $display("trace %0d: router %0d %s vc%0d: packet %0d leaves ahead of waiting packet %0d (%0d heads, %0d claims)",
                 cycle, node, dir_name(out), vc, record.packet, waiter.packet, overtakes[waiting],
                 claims[waiting]);
      end
      if (!record.flit.tail && claims[waiting] == claim_bound(vc) + 1) begin
        fail($sformatf("router %0d %s vc%0d: head of packet %0d (node %0d to %0d) lost its output VC to %0d other packets, limit %0d with T(c) = %0d",
                       node, dir_name(out), vc, waiter.packet, waiter.src, waiter.dst,
                       claims[waiting], claim_bound(vc), threshold_of(vc)));
      end
      if (overtakes[waiting] == overtake_bound(vc) + 1) begin
        fail($sformatf("router %0d %s vc%0d: head of packet %0d (node %0d to %0d) saw %0d other heads leave ahead of it, limit %0d with T(c) = %0d",
                       node, dir_name(out), vc, waiter.packet, waiter.src, waiter.dst,
                       overtakes[waiting], overtake_bound(vc), threshold_of(vc)));
      end
    end
  endfunction

  function automatic void close_wait(int unsigned serial);
    heads_watched++;
    if (!overtakes.exists(serial)) return;
    if (overtakes[serial] > most_overtakes) most_overtakes = overtakes[serial];
    if (claims[serial] > most_claims) most_claims = claims[serial];
    if (int'(serial) == victim_serial) victim_overtakes += overtakes[serial];
    overtakes.delete(serial);
    claims.delete(serial);
  endfunction

  // Check a delivered packet against its bound from injection to delivery
  function automatic void check_delivery(flit_rec_t record);
    int unsigned latency = cycle - head_inject[record.packet];
    if (latency > latency_max) latency_max = latency;
    if (delivery_limit.exists(record.packet) && latency > delivery_limit[record.packet]) begin
      fail($sformatf("packet %0d (node %0d to %0d vc%0d) delivered %0d cycles after injection, bound %0d",
                     record.packet, record.src, record.dst, record.flit.vc, latency,
                     delivery_limit[record.packet]));
    end
    head_inject.delete(record.packet);
    delivery_limit.delete(record.packet);
  endfunction

  // Queue a packet with its delivery bound
  function automatic void make_bounded_packet(int unsigned src, int unsigned vc, int unsigned dst,
                                              int unsigned length);
    make_packet(src, vc, dst, length);
    delivery_limit[packet_count] = delivery_bound(src, dst, vc, length);
  endfunction

  function automatic void start_watch(int unsigned length, int unsigned routers);
    watch_heads = 1'b1;
    stamp_time = 1'b1;
    stream_length_max = length;
    stream_routers = routers;
    heads_watched = 0;
    most_overtakes = 0;
    most_claims = 0;
    latency_max = 0;
    victim_overtakes = 0;
  endfunction

  // Stop a trial once the victim head has lost its output VC several times the bound allows, or
  // once the watchdog has seen it in the mesh too long, so a starved trial ends early
  function automatic bit victim_starved(int unsigned vc);
    if (cycle > victim_inject + STARVE_LIMIT + 256) return 1'b1;
    if (!overtakes.exists(victim_serial)) return 1'b0;
    return claims[victim_serial] > STARVE_FACTOR * claim_bound(vc) ||
        overtakes[victim_serial] > STARVE_FACTOR * overtake_bound(vc);
  endfunction

  // One starvation trial. The sources stream back to back on one VC to the destination, through
  // the victim's router, and the victim node injects one packet to the same destination once the
  // streams are warm.
  task automatic starve_trial(int unsigned first_source, int unsigned source_count,
                              int unsigned victim, int unsigned dst, int unsigned vc,
                              int unsigned stream_length, int unsigned victim_length,
                              int unsigned gap, int unsigned offset,
                              ref int unsigned latency_most, ref int unsigned ahead_most,
                              ref int unsigned contested, ref int unsigned passes,
                              ref int unsigned starved);
    int unsigned out = xy_port(victim, dst);
    int unsigned crossed_base;
    int unsigned passed_base;
    int unsigned start;
    int unsigned limit;
    int unsigned latency;
    int unsigned ahead_limit;
    int unsigned routers = path_routers(victim, dst);
    for (int unsigned source = first_source; source < first_source + source_count; source++) begin
      add_feed(source, vc, dst, dst, stream_length, 0, gap);
    end
    run_feeds_keep(STREAM_WARM_UP + offset);

    // Inject the victim and keep the streams going until it is delivered or its bound runs out
    victim_serial = int'(serial_count);
    make_bounded_packet(victim, vc, dst, victim_length);
    victim_packet = int'(packet_count);
    victim_done = -1;
    victim_inject = cycle;
    limit = delivery_limit[packet_count];
    start = cycle;
    crossed_base = crossings[victim][out][vc];
    passed_base = passed_at[victim][out][vc];
    while (victim_done < 0 && cycle < start + limit + 2 && !victim_starved(vc)) run_feeds_keep(1);
    feed_q.delete();
    if (crossings[victim][out][vc] - crossed_base > victim_length) contested++;
    passes += passed_at[victim][out][vc] - passed_base;

    // Stream packets delivered ahead: the claims at every router of the path, and the flits
    // already between the victim's router and its destination
    ahead_limit = routers * ((stream_length > 1) ? claim_bound(vc) : overtake_bound(vc)) +
        routers * VC_DEPTH + EJECT_DEPTH;
    if (victim_done < 0) begin
      starved++;
      fail($sformatf("starved: node %0d vc%0d packet of %0d flits injected in cycle %0d, not delivered at node %0d after %0d cycles, %0d stream packets of %0d flits with gap %0d delivered meanwhile",
                     victim, vc, victim_length, victim_inject, dst, cycle - victim_inject,
                     tails_at[dst][vc] - victim_base, stream_length, gap));
      if (overtakes.exists(victim_serial)) begin
        $display("%s: the waiting victim head saw %0d heads leave ahead of it, %0d of them claims",
                 case_name, overtakes[victim_serial], claims[victim_serial]);
      end
    end else begin
      latency = victim_done - victim_inject;
      if (latency > latency_most) latency_most = latency;
      if (victim_ahead > ahead_most) ahead_most = victim_ahead;
      $display("%s: vc%0d, gap %0d, %0d-flit packet at offset %0d: injected in cycle %0d, delivered after %0d cycles (bound %0d) behind %0d stream packets (bound %0d)",
               case_name, vc, gap, victim_length, offset, victim_inject, latency, limit,
               victim_ahead, ahead_limit);
      if (victim_ahead > ahead_limit) begin
        fail($sformatf("node %0d vc%0d packet delivered behind %0d stream packets, bound %0d",
                       victim, vc, victim_ahead, ahead_limit));
      end
    end
    drain_and_check();
    victim_serial = -1;
    victim_packet = -1;
  endtask

  // Starvation trials on one latency and one bulk VC, for a single-flit and a full-length victim,
  // injected at several offsets into a stream packet. The streams run back to back, then with
  // gaps between packets that leave the merged stream one or two idle cycles in a while.
  task automatic run_starve(int unsigned first_source, int unsigned source_count,
                            int unsigned victim, int unsigned dst, int unsigned stream_length);
    localparam int unsigned GAPS = 3;
    vc_t starve_vcs[2] = '{VC_LAT_REQ, VC_BULK_REQ};
    int unsigned victim_lengths[2] = '{1, MAX_DATA_FLITS + 1};
    int unsigned latency_most = 0;
    int unsigned ahead_most = 0;
    int unsigned contested = 0;
    int unsigned passes = 0;
    int unsigned trials = 0;
    int unsigned starved = 0;
    int unsigned gap;
    string label = $sformatf("%s_%0dx%0d_h%0d", case_name, MESH_Y, MESH_X, HOP_LIMIT);
    set_thresholds(LATENCY_THRESHOLD, BULK_THRESHOLD);
    start_watch(stream_length, victim - first_source + 1);
    $display("%s: nodes %0d to %0d stream %0d-flit packets to node %0d, node %0d injects one packet",
             case_name, first_source, first_source + source_count - 1, stream_length, dst, victim);
    $display("%s: claim bound %0d and %0d, head bound %0d and %0d (latency and bulk class)",
             case_name, claim_bound(VC_LAT_REQ), claim_bound(VC_BULK_REQ),
             overtake_bound(VC_LAT_REQ), overtake_bound(VC_BULK_REQ));
    foreach (starve_vcs[vc_index]) begin
      foreach (victim_lengths[length_index]) begin
        for (int unsigned step = 0; step < GAPS; step++) begin
          gap = (step == 0) ? 0 : (source_count - 1) * stream_length + step;
          for (int unsigned offset = 0; offset < STARVE_OFFSETS; offset++) begin
            starve_trial(first_source, source_count, victim, dst, starve_vcs[vc_index],
                         stream_length, victim_lengths[length_index], gap, offset, latency_most,
                         ahead_most, contested, passes, starved);
            trials++;
          end
        end
      end
    end
    $display("%s: %0d trials, %0d starved, %0d with stream flits on the victim's output while it waited, %0d stream flits passed the victim's router in bypass",
             case_name, trials, starved, contested, passes);
    $display("%s: %0d heads watched, at most %0d heads and %0d claims ahead of one, %0d heads ahead of victims in all",
             case_name, heads_watched, most_overtakes, most_claims, victim_overtakes);
    $display("FIGURE %s_victim_latency_max %0d", label, latency_most);
    $display("FIGURE %s_head_claims_max %0d", label, most_claims);
    $display("FIGURE %s_victims_starved %0d", label, starved);
    expect_seen("trials with stream flits on the victim's output while it waited", contested);
    if (BYPASS) expect_seen("stream flits that passed the victim's router in bypass", passes);
    report_bypass();
  endtask

  // Case: random streams on shared VCs at random nodes, back to back or with one or two idle
  // cycles between packets, and single packets from random nodes on the same VCs. Every packet
  // is checked against its delivery bound.
  task automatic run_stream_random_bound();
    localparam int unsigned PHASES = 6;
    localparam int unsigned PHASE_CYCLES = 500;
    int unsigned shared_vc[2];
    int unsigned streams;
    int unsigned node;
    int unsigned dst_a;
    int unsigned dst_b;
    int unsigned vc;
    int unsigned made;
    start_watch(MAX_DATA_FLITS + 1, MESH_X + MESH_Y - 1);
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      set_thresholds($urandom_range(8, 0), $urandom_range(12, 0));
      shared_vc[0] = $urandom_range(NUM_VCS - 1, 0);
      shared_vc[1] = $urandom_range(1, 0) ? shared_vc[0] : $urandom_range(NUM_VCS - 1, 0);
      streams = $urandom_range(NUM_NODES / 2 + 1, 2);
      for (int unsigned index = 0; index < streams; index++) begin
        node = $urandom_range(NUM_NODES - 1, 0);
        dst_a = (node + $urandom_range(NUM_NODES - 1, 1)) % NUM_NODES;
        dst_b = $urandom_range(1, 0) ? dst_a : (node + $urandom_range(NUM_NODES - 1, 1)) % NUM_NODES;
        add_feed(node, shared_vc[$urandom_range(1, 0)], dst_a, dst_b,
                 $urandom_range(MAX_DATA_FLITS + 1, 1), 0, $urandom_range(2, 0));
      end
      $display("%s: phase %0d, %0d streams on vc%0d and vc%0d, thresholds %0d and %0d", case_name,
               phase, streams, shared_vc[0], shared_vc[1], threshold_of(VC_LAT_REQ),
               threshold_of(VC_BULK_REQ));

      // Keep the streams busy and add single packets from random nodes
      made = packet_count;
      for (int unsigned step_index = 0; step_index < PHASE_CYCLES; step_index++) begin
        foreach (feed_q[index]) begin
          if (pending_q[feed_q[index].node][feed_q[index].vc].size() < 2) begin
            make_bounded_packet(feed_q[index].node, feed_q[index].vc,
                                $urandom_range(1, 0) ? feed_q[index].dst_a : feed_q[index].dst_b,
                                feed_q[index].length);
          end
        end
        if ($urandom_range(11, 0) == 0) begin
          node = $urandom_range(NUM_NODES - 1, 0);
          vc = shared_vc[$urandom_range(1, 0)];
          make_bounded_packet(node, vc, (node + $urandom_range(NUM_NODES - 1, 1)) % NUM_NODES,
                              $urandom_range(MAX_DATA_FLITS + 1, 1));
        end
        tick();
      end
      feed_q.delete();
      drain_and_check();
      $display("%s: phase %0d done in cycle %0d, %0d packets, %0d flits delivered so far",
               case_name, phase, cycle, packet_count - made, delivered_count);
    end

    // Every flit sent is delivered exactly once
    if (delivered_count != serial_count) begin
      fail($sformatf("%0d flits made, %0d delivered", serial_count, delivered_count));
    end
    if (delivery_limit.size() != 0) begin
      fail($sformatf("%0d packets were never checked against their bound", delivery_limit.size()));
    end
    $display("%s: %0d packets, %0d heads watched, at most %0d heads and %0d claims ahead of one, latency at most %0d cycles",
             case_name, packet_count, heads_watched, most_overtakes, most_claims, latency_max);
    $display("FIGURE %s_%0dx%0d_h%0d_latency_max %0d", case_name, MESH_Y, MESH_X, HOP_LIMIT,
             latency_max);
    expect_seen("heads that left ahead of a waiting head", most_overtakes);
    report_bypass();
  endtask

  // Watched head of the due-token case and the scenarios of the review cases. Lost eligible
  // cycles are counted from the testbench's own credit, token and output VC models.
  int hol_serial = -1;
  int unsigned hol_node;
  int unsigned hol_port;
  int unsigned hol_dir;
  int hol_blocker;
  bit hol_eligible_prev;
  bit hol_aged_wait;
  int unsigned hol_lost_run;
  int unsigned hol_lost_total;
  int unsigned hol_lost_most;
  int unsigned hol_heads;
  int unsigned seen_hol_aged_wait;
  int unsigned seen_hol_tail_cut;
  int unsigned seen_hol_head_passed;
  int unsigned seen_handback_last;
  int unsigned handback_router;
  int unsigned handback_vc;

  // Body flit sent on a credit that returns in its own setup cycle
  int return_vc = -1;
  int return_packet = -1;
  bit return_sent_prev;
  int unsigned seen_return_setup;
  int unsigned seen_return_setup_next;

  // Start watching a head that is queued at a node but not yet injected
  function automatic void watch_hol(int unsigned serial, int unsigned node, int unsigned port,
                                    int unsigned dir);
    hol_serial = int'(serial);
    hol_node = node;
    hol_port = port;
    hol_dir = dir;
    hol_blocker = -1;
    hol_eligible_prev = 1'b0;
    hol_aged_wait = 1'b0;
    hol_lost_run = 0;
    hol_lost_total = 0;
  endfunction

  // Observe one cycle, after its traversal and with its setup view built
  function automatic void watch_review_cases();
    if (hol_serial >= 0) watch_hol_cycle();
    if (history_valid) detect_handback();
    if (return_vc >= 0) detect_return_setup();
  endfunction

  function automatic void watch_hol_cycle();
    flit_rec_t record;
    int unsigned vc;
    int next = neighbour(hol_node, hol_dir);
    bit granted = 1'b0;
    bit front;
    bit ready;
    bit resource;
    bit vc_free;
    chain_t chain;
    if (!outstanding.exists(hol_serial)) return;
    record = outstanding[hol_serial];
    vc = record.flit.vc;

    // Close the setup cycle before, whose grant leaves in this traversal
    foreach (chain_q[index]) begin
      chain = chain_q[index];
      if (chain.serial == hol_serial && chain.start == hol_node) granted = 1'b1;

      // Tail of the packet the aged head waited for, cut short at the next router by its own flit
      if (hol_aged_wait && outstanding[chain.serial].packet == hol_blocker &&
          outstanding[chain.serial].flit.tail && chain.start == hol_node &&
          chain.dir == hol_dir && chain.cut && int'(chain.stop) == next &&
          chain_from(next, hol_dir) >= 0) begin
        seen_hol_tail_cut++;
        if (head_passed.exists(hol_blocker) && head_passed[hol_blocker][next]) begin
          seen_hol_head_passed++;
        end
      end
    end
    if (hol_eligible_prev && !granted) begin
      hol_lost_run++;
      hol_lost_total++;
      if (hol_lost_run > hol_lost_most) hol_lost_most = hol_lost_run;
      if (hol_lost_run == window_bound(vc) + 1) begin
        fail($sformatf("router %0d: head %0d lost %0d eligible cycles in a row, bound %0d with T(c) = %0d",
                       hol_node, hol_serial, hol_lost_run, window_bound(vc), threshold_of(vc)));
      end
    end else begin
      hol_lost_run = 0;
    end
    if (granted) begin
      hol_heads++;
      if (trace) begin
        $display("trace %0d: watched head %0d granted after %0d lost eligible cycles", cycle - 1,
                 hol_serial, hol_lost_total);
      end
      hol_serial = -1;
      return;
    end

    // Judge eligibility in this setup cycle
    front = where_node.exists(hol_serial) && buffer_q[hol_node][hol_port][vc].size() != 0 &&
        buffer_q[hol_node][hol_port][vc][0] == hol_serial;
    ready = front && cycle > enter_cycle[hol_serial];
    resource = credit_used[hol_node][hol_dir][vc] < MESH_SLOTS ||
        (planned_hops(hol_node, hol_dir, record.dst) > 1 && token_free(hol_node, hol_dir, vc));
    vc_free = link_open[hol_node][hol_dir][vc] < 0 ||
        link_open[hol_node][hol_dir][vc] == int'(record.packet);
    hol_eligible_prev = ready && resource && vc_free;

    // Note an aged head that now waits for a packet holding its output VC
    if (ready && !vc_free && hol_lost_total > threshold_of(vc) && !hol_aged_wait &&
        planned_hops(hol_node, hol_dir, record.dst) > 1) begin
      hol_aged_wait = 1'b1;
      hol_blocker = link_open[hol_node][hol_dir][vc];
      seen_hol_aged_wait++;
    end
  endfunction

  // A passing grant on the last credit of the watched router and VC whose flit stopped upstream
  function automatic void detect_handback();
    top_t top = top_prev[handback_router][PORT_EAST];
    top_t incoming;
    int upstream = neighbour(handback_router, PORT_WEST);
    if (upstream < 0 || !top.valid || top.distance == 0 || top.ssr.vc != handback_vc) return;
    incoming = top_prev[upstream][PORT_EAST];
    if (incoming.valid && incoming.source == top.source && link_serial[upstream][PORT_EAST] < 0 &&
        link_serial[handback_router][PORT_EAST] < 0 &&
        empty_at_setup[handback_router][PORT_WEST][handback_vc] &&
        top.ssr.hops == top.distance + 1 &&
        credit_free_prev[handback_router][PORT_EAST][handback_vc] == 1) begin
      seen_handback_last++;
      if (trace) begin
        $display("trace %0d: router %0d hands back its last east vc%0d credit", cycle,
                 handback_router, handback_vc);
      end
    end
  endfunction

  // Case: an aged head at router 1 waits for east VC 2, held by a two-flit packet from router 0
  // that was stopped at router 1 behind a flit for node 1. The head's plan passes router 2, whose
  // own flits to node 3 can cut the packet's tail short there. The head must keep the
  // head-of-line bound of the router design in every trial.
  task automatic run_pipe_aged_due_token();
    localparam int unsigned OFFSETS = 2;
    localparam int unsigned ROUNDS = 16;
    localparam int unsigned MINIMUM = 4;
    int unsigned vc = VC_BULK_REQ;
    set_thresholds(NEVER_AGED, 0);
    stamp_time = 1'b1;
    hol_lost_most = 0;
    hol_heads = 0;
    handback_router = 0;
    add_feed(2, VC_BULK_RSP, 3, 3, 1);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      send_rate[2] = 30 + 10 * (round % 8);
      for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
        hold_ejection(1, vc, DRAIN_LIMIT);
        for (int unsigned index = 0; index <= EJECT_DEPTH; index++) make_packet(0, vc, 1, 1);
        make_packet(0, vc, 3, 2);
        run_feeds_keep(30);
        eject_hold[1][vc] = 1'b0;
        run_feeds_keep(offset);
        watch_hol(serial_count, 1, PORT_LOCAL, PORT_EAST);
        make_packet(1, vc, 3, 1);
        run_feeds_keep(60);
        if (hol_serial >= 0) fail($sformatf("watched head %0d not granted within 60 cycles", hol_serial));
        hol_serial = -1;
      end
      $display("%s: node 2 sends at %0d percent: %0d aged waits, %0d tails cut short at router 2, %0d of them after their head passed",
               case_name, send_rate[2], seen_hol_aged_wait, seen_hol_tail_cut, seen_hol_head_passed);
    end
    feed_q.delete();
    drain_and_check();
    $display("%s: %0d heads watched, at most %0d eligible cycles lost in a row (bound %0d)",
             case_name, hol_heads, hol_lost_most, window_bound(vc));
    expect_count("aged head waiting for an output VC held by a packet stopped at its router",
                 seen_hol_aged_wait, MINIMUM);
    expect_seen("tail of that packet cut short at the next router by its own flit",
                seen_hol_tail_cut);
    expect_seen("the same after its head passed the next router", seen_hol_head_passed);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: router 2 grants a flit from router 0 on its last east credit, router 1 stops the flit
  // behind a flit for node 1, and router 2 hands the credit back. A stream from node 2 on the
  // same VC then starts at once and must keep one flit per cycle, and every flit is delivered.
  task automatic run_pipe_handback_stream();
    localparam int unsigned WARM_UP = 30;
    localparam int unsigned WINDOW = 200;
    localparam int unsigned ROUNDS = 2;
    vc_t handback_vcs[2] = '{VC_LAT_RSP, VC_BULK_REQ};
    int unsigned start;
    int unsigned base;
    int unsigned flits;
    int unsigned seen_start;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    handback_router = 2;
    foreach (handback_vcs[vc_index]) begin
      handback_vc = handback_vcs[vc_index];
      for (int unsigned round = 0; round < ROUNDS; round++) begin

        // Leave router 2 one east credit and a flit at the front of router 1's west VC
        hold_ejection(1, handback_vc, DRAIN_LIMIT);
        hold_ejection(3, handback_vc, DRAIN_LIMIT);
        for (int unsigned index = 0; index <= EJECT_DEPTH; index++) begin
          make_packet(0, handback_vc, 1, 1);
        end
        for (int unsigned index = 0; index < EJECT_DEPTH + MESH_SLOTS - 1; index++) begin
          make_packet(2, handback_vc, 3, 1);
        end
        repeat (40) tick();

        // Send the flit that router 1 stops, then the stream once the grant is handed back
        seen_start = seen_handback_last;
        make_packet(0, handback_vc, 3, 1);
        start = cycle;
        while (seen_handback_last == seen_start && cycle < start + 20) tick();
        if (seen_handback_last == seen_start) begin
          fail($sformatf("router 2 handed back no east vc%0d credit", handback_vc));
        end
        eject_hold[1][handback_vc] = 1'b0;
        eject_hold[3][handback_vc] = 1'b0;
        add_feed(2, handback_vc, 3, 3, 1);
        run_feeds_keep(WARM_UP);
        base = crossings[2][PORT_EAST][handback_vc];
        run_feeds(WINDOW);
        flits = crossings[2][PORT_EAST][handback_vc] - base;
        drain_and_check();
        $display("%s: vc%0d round %0d: %0d flits on router 2's east link in %0d cycles after the hand-back (expected %0d)",
                 case_name, handback_vc, round, flits, WINDOW, WINDOW);
        if (flits != WINDOW) begin
          fail($sformatf("vc%0d stream kept %0d of %0d cycles after a handed-back credit",
                         handback_vc, flits, WINDOW));
        end
      end
    end
    if (delivered_count != serial_count) begin
      fail($sformatf("%0d flits made, %0d delivered", serial_count, delivered_count));
    end
    expect_count("last east credit of router 2 handed back", seen_handback_last,
                 ROUNDS * 2);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: a credit taken between allocation and setup. Node 2 stops ejecting and flits from
  // router 0 leave router 1 one or two east credits. A flit from node 1 to node 3 is then cut
  // short at router 2 onto its landing slot, so router 1's token stays lent. A flit from router 0
  // to node 2 and one from node 1 to node 3 then meet at router 1, the second offset cycles
  // after the first. The local flit plans to pass router 2 but can go only one hop on a credit.
  // When the passing flit takes router 1's last credit at the end of the local flit's
  // allocation cycle and none returns in its setup cycle, the local flit must send no request
  // then. It leaves later on a returned credit, once and in order.
  task automatic run_pipe_credit_setup();
    localparam int unsigned MINIMUM = 10;
    int unsigned seen_start;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      seen_start = seen_credit_setup;
      for (int unsigned fill = MESH_SLOTS - 2; fill <= MESH_SLOTS - 1; fill++) begin
        for (int unsigned pause = 6; pause <= 14; pause += 4) begin
          for (int offset = -2; offset <= 2; offset++) begin
            hold_ejection(2, vc, DRAIN_LIMIT);
            for (int unsigned index = 0; index < EJECT_DEPTH + fill; index++) begin
              make_packet(0, vc, 2, 1);
            end
            repeat (30) tick();
            make_packet(1, vc, 3, 1);
            repeat (pause) tick();
            offset_pair(0, vc, 2, 1, 1, vc, 3, 1, offset);
            repeat (20) tick();
            drain_and_check();
          end
        end
      end
      $display("%s: vc%0d: %0d occurrences", case_name, vc, seen_credit_setup - seen_start);
    end
    $display("%s: %0d requests withheld", case_name, seen_withheld);
    expect_count("local flit planned past router 2 without its token, whose last credit a passing flit took before its setup cycle",
                 seen_credit_setup_fallback, MINIMUM);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: a due token whose flit was cut short at the next router. Node 2 stops ejecting and
  // the flits ahead fill its router's west VC to two or three flits. Node 1 then sends B and C
  // to node 3. Router 2 cuts B short onto its landing slot, so the token that C would be sent
  // on never comes back, and router 2 must not let C pass while B's write is registered. C lands
  // on router 2's last credit or waits for one.
  task automatic run_pipe_due_token_cut();
    localparam int unsigned MINIMUM = 8;
    int unsigned seen_start;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      seen_start = seen_due_token_cut;
      for (int unsigned source = 0; source <= 1; source++) begin
        for (int unsigned fill = 2; fill <= MESH_SLOTS; fill++) begin
          for (int unsigned gap = 0; gap <= 2; gap++) begin
            hold_ejection(2, vc, DRAIN_LIMIT);
            for (int unsigned index = 0; index < EJECT_DEPTH + fill; index++) begin
              make_packet(source, vc, 2, 1);
            end
            repeat (30) tick();
            make_packet(1, vc, 3, 1);
            repeat (gap) tick();
            make_packet(1, vc, 3, 1);
            repeat (30) tick();
            drain_and_check();
          end
        end
      end
      $display("%s: vc%0d: %0d occurrences", case_name, vc, seen_due_token_cut - seen_start);
    end
    $display("%s: %0d flits cut short onto the last free slot, %0d requests withheld", case_name,
             seen_cut_last_slot, seen_withheld);
    expect_count("flit set up on the token of a flit cut short at the next router",
                 seen_due_token_cut, MINIMUM);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: a head allocated on a release that does not happen. Router 0's latency flits age
  // against its urgent flits for node 1, whose ejection is slow, and outrank router 1's bulk
  // tails. Router 0's bulk heads for the row end stop at router 1 while router 1's packet holds
  // the output VC. Allocation counts the release of the tail, the output's candidate, so a head
  // of another input becomes the next candidate, and when an aged passing request outranks the
  // tail the head finds the output VC still held at setup and must send no request. Router 1's
  // packets first go to the row end, as in pipe_tail_outranked, and then to node 2 in two
  // flits, so that router 2 holds neither the output VC nor a flit of the VC and would let the
  // head pass if it were sent.
  task automatic run_pipe_withheld_head_pass();
    int unsigned seen_start;
    set_thresholds(0, NEVER_AGED);
    for (int unsigned phase = 0; phase < 2; phase++) begin
      seen_start = seen_withheld_head_free;
      send_rate[1] = 60;
      hold_ejection(1, VC_LAT_REQ, 2);
      if (phase == 0) add_feed(1, VC_BULK_REQ, MESH_X - 1, MESH_X - 1, 3);
      else add_feed(1, VC_BULK_REQ, 2, 2, 2);
      add_feed(0, VC_BULK_REQ, MESH_X - 1, MESH_X - 1, 2);
      add_feed(0, VC_LAT_RSP, MESH_X - 1, MESH_X - 1, 1);
      add_feed(0, VC_LAT_REQ, 1, 1, 1, 3);
      run_feeds(3000);
      drain_and_check();
      $display("%s: router 1's packets to node %0d: %0d heads behind an outranked tail, %0d with router 2 free",
               case_name, phase == 0 ? MESH_X - 1 : 2, seen_withheld_head_setup,
               seen_withheld_head_free - seen_start);
    end
    $display("%s: %0d requests withheld, %0d of them let pass by the next router", case_name,
             seen_withheld, seen_withheld_passed);
    expect_seen("head of another input allocated behind a tail that an aged passing request outranked",
                seen_withheld_head_setup);
    expect_seen("the same with the next router free to let the head pass", seen_withheld_head_free);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Count router 1's east requests of the watched packet that go on a return of their setup
  // cycle, with no credit in the counter before it
  function automatic void detect_return_setup();
    ssr_t request = probe_ssr[1][PORT_EAST];
    int unsigned returned = credit_returned[1][PORT_EAST][return_vc];
    bit sent_on_return = 1'b0;
    int front;
    if (request.valid === 1'b1 && request.vc == return_vc && !request.head && returned != 0 &&
        credit_used[1][PORT_EAST][return_vc] + returned >= MESH_SLOTS) begin
      front = buffer_q[1][PORT_LOCAL][return_vc].size() != 0 ?
          int'(buffer_q[1][PORT_LOCAL][return_vc][0]) : -1;
      if (front >= 0 && int'(outstanding[front].packet) == return_packet) begin
        sent_on_return = 1'b1;
        seen_return_setup++;
        if (return_sent_prev) seen_return_setup_next++;
        if (trace) begin
          $display("trace %0d: router 1 east request of flit %0d on a credit returned now", cycle,
                   front);
        end
      end
    end
    return_sent_prev = sent_on_return;
  endfunction

  // Case: node 2 stops ejecting while node 1 sends it a five-flit packet, so the first three
  // flits fill router 2's west VC and the fourth, a body flit, waits at router 1 with no credit
  // and none due. Node 2 then ejects one flit every one, two or three cycles, so router 1 gets
  // its credits back that far apart and sends the body flit and the tail on them. Each flit
  // must leave once with its own head and tail bits, the tail must release router 1's east VC,
  // and a packet from node 0 on the same VC must then pass router 1.
  task automatic run_pipe_return_setup_twice();
    localparam int unsigned LENGTH = MAX_DATA_FLITS + 1;
    localparam int unsigned PERIODS = 3;
    localparam int unsigned ROUNDS = 2;
    localparam int unsigned LATER_LIMIT = 100;
    int unsigned trials = 0;
    int unsigned base;
    int unsigned start;
    int unsigned first;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned period = 1; period <= PERIODS; period++) begin
        for (int unsigned round = 0; round < ROUNDS; round++) begin

          // Fill node 2's ejection buffer, then router 2's west VC with the packet's first flits
          hold_ejection(2, vc, DRAIN_LIMIT);
          for (int unsigned index = 0; index < EJECT_DEPTH; index++) make_packet(1, vc, 2, 1);
          first = serial_count;
          make_packet(1, vc, 2, LENGTH);
          return_vc = int'(vc);
          return_packet = int'(packet_count);
          repeat (40 + round) tick();
          if (buffer_q[1][PORT_LOCAL][vc].size() == 0 ||
              buffer_q[1][PORT_LOCAL][vc][0] != first + MESH_SLOTS) begin
            fail($sformatf("vc%0d: the body flit %0d does not wait at the front of router 1",
                           vc, first + MESH_SLOTS));
          end

          // Eject again, and queue a packet from node 0 through router 1 on the same VC
          hold_ejection(2, vc, period);
          base = tails_at[3][vc];
          make_packet(0, vc, 3, 2);
          start = cycle;
          while (tails_at[3][vc] == base && cycle < start + LATER_LIMIT) tick();
          if (tails_at[3][vc] == base) begin
            fail($sformatf("vc%0d, returns %0d cycles apart: the packet from node 0 was not delivered %0d cycles after the tail left router 1",
                           vc, period, LATER_LIMIT));
          end
          return_vc = -1;
          drain_and_check();
          trials++;
        end
      end
      $display("%s: vc%0d: %0d requests on a return of their setup cycle so far, %0d of them right after another",
               case_name, vc, seen_return_setup, seen_return_setup_next);
    end
    if (delivered_count != serial_count) begin
      fail($sformatf("%0d flits made, %0d delivered", serial_count, delivered_count));
    end
    expect_count("body flit sent on a credit returned in its setup cycle", seen_return_setup,
                 trials);
    expect_count("the tail sent on the next return in the cycle after", seen_return_setup_next,
                 NUM_VCS * ROUNDS);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Case: node 0 sends P to node 1 and Q to node 3 on one VC, back to back. Both stop at router
  // 1's west VC, in consecutive cycles, while nodes 2 and 3 send urgent flits to node 1 on the
  // same VC with two idle cycles after each, so P often loses router 1's local output in its
  // first allocation. P must leave router 1 for node 1 before Q leaves it, and Q must leave on
  // its own route to node 3.
  task automatic run_pipe_landed_skip();
    localparam int unsigned OFFSETS = 6;
    localparam int unsigned ROUNDS = 3;
    localparam int unsigned MINIMUM = 16;
    int unsigned first;
    int unsigned p_serial[$];
    int unsigned p_key;
    int unsigned q_key;
    set_thresholds(NEVER_AGED, NEVER_AGED);
    stamp_time = 1'b1;
    watch_landed = 1'b1;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      p_serial.delete();
      add_feed(3, vc, 1, 1, 1, 3, 2);
      add_feed(2, vc, 1, 1, 1, 3, 2);
      run_feeds_keep(20);
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
          p_serial.push_back(serial_count);
          make_packet(0, vc, 1, 1);
          make_packet(0, vc, 3, 1);
          run_feeds_keep(12 + offset);
        end
      end
      feed_q.delete();
      drain_and_check();

      // Compare the departures from router 1 of every pair
      foreach (p_serial[index]) begin
        first = p_serial[index];
        p_key = first * NUM_NODES + 1;
        q_key = (first + 1) * NUM_NODES + 1;
        if (!depart_cycle.exists(p_key) || !depart_cycle.exists(q_key)) begin
          fail($sformatf("vc%0d: flit %0d or %0d never left router 1", vc, first, first + 1));
        end else if (depart_cycle[p_key] >= depart_cycle[q_key]) begin
          fail($sformatf("vc%0d: flit %0d for node 3 left router 1 in cycle %0d, the flit %0d ahead of it in cycle %0d",
                         vc, first + 1, depart_cycle[q_key], first, depart_cycle[p_key]));
        end
      end
      $display("%s: vc%0d: %0d pairs, %0d times the first flit lost its first allocation with the second landing behind it so far",
               case_name, vc, p_serial.size(), seen_landed_skip);
    end
    watch_landed = 1'b0;
    if (delivered_count != serial_count) begin
      fail($sformatf("%0d flits made, %0d delivered", serial_count, delivered_count));
    end
    expect_count("flit that lost its first allocation at router 1 with the next flit landing behind it",
                 seen_landed_skip, MINIMUM);
  endtask

  // Tail of one packet with the head of the next behind it in router 1's west VC, while the
  // watched head waits aged for the same output VC
  int unsigned seen_boundary_aged;
  bit boundary_seen;

  function automatic void detect_boundary();
    int unsigned vc;
    int unsigned serial;
    if (hol_serial < 0 || boundary_seen || !outstanding.exists(hol_serial)) return;
    vc = outstanding[hol_serial].flit.vc;
    if (hol_lost_total <= threshold_of(vc)) return;
    for (int unsigned position = 0; position + 1 < buffer_q[1][PORT_WEST][vc].size(); position++) begin
      serial = buffer_q[1][PORT_WEST][vc][position];
      if (outstanding[serial].flit.tail && !outstanding[serial].flit.head &&
          outstanding[buffer_q[1][PORT_WEST][vc][position+1]].flit.head &&
          xy_port(1, outstanding[serial].dst) == PORT_EAST) begin
        boundary_seen = 1'b1;
        seen_boundary_aged++;
        break;
      end
    end
  endfunction

  // Case: node 0 streams two-flit packets on one VC to node 3 back to back, and node 3 ejects
  // one flit every two or three cycles, so router 1's east credits come back one at a time and
  // the stream backs up into router 1's west VC with packet boundaries inside it. Node 1 then
  // sends head H to node 3 on the same VC. H must not lose more than T(c) + 43 eligible cycles in
  // a row, nor its output VC to more than C other packets after it is aged.
  task automatic run_pipe_aged_vs_passing_stream();
    localparam int unsigned OFFSETS = 4;
    localparam int unsigned WAIT_LIMIT = 600;
    localparam int unsigned MINIMUM = 8;
    vc_t stream_vcs[2] = '{VC_LAT_REQ, VC_BULK_REQ};
    int unsigned start;
    int unsigned heads = 0;
    int unsigned vc;
    set_thresholds(LATENCY_THRESHOLD, BULK_THRESHOLD);
    start_watch(2, 2);
    hol_lost_most = 0;
    hol_heads = 0;
    foreach (stream_vcs[vc_index]) begin
      vc = stream_vcs[vc_index];
      for (int unsigned period = 2; period <= 3; period++) begin
        for (int unsigned length = 1; length <= 2; length++) begin
          for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
            hold_ejection(3, vc, period);
            add_feed(0, vc, 3, 3, 2);
            run_feeds_keep(STREAM_WARM_UP + offset);
            watch_hol(serial_count, 1, PORT_LOCAL, PORT_EAST);
            boundary_seen = 1'b0;
            make_packet(1, vc, 3, length);
            start = cycle;
            while (hol_serial >= 0 && cycle < start + WAIT_LIMIT) begin
              run_feeds_keep(1);
              detect_boundary();
            end
            if (hol_serial >= 0) begin
              fail($sformatf("vc%0d, ejection every %0d cycles: head %0d not granted at router 1 within %0d cycles",
                             vc, period, hol_serial, WAIT_LIMIT));
              hol_serial = -1;
            end
            heads++;
            feed_q.delete();
            drain_and_check();
          end
        end
      end
      $display("%s: vc%0d: %0d heads, at most %0d eligible cycles lost in a row (bound %0d), %0d aged with a packet boundary in router 1's west VC so far",
               case_name, vc, heads, hol_lost_most, window_bound(vc), seen_boundary_aged);
    end
    $display("%s: %0d heads watched at every router, at most %0d claims and %0d heads ahead of one",
             case_name, heads_watched, most_claims, most_overtakes);
    if (delivered_count != serial_count) begin
      fail($sformatf("%0d flits made, %0d delivered", serial_count, delivered_count));
    end
    expect_count("aged head at router 1 with a tail and the next head behind it in the west VC",
                 seen_boundary_aged, MINIMUM);
    probe_bypass(0, MESH_X - 1);
  endtask

  // Directed bypass cases run only where their routers exist
  function automatic bit needs_row(int unsigned length, int unsigned rows, int unsigned hop_limit);
    if ((!BYPASS && hop_limit > 1) || MESH_X < length || MESH_Y < rows || HOP_LIMIT < hop_limit)
    begin
      fail($sformatf("%s needs a row of %0d routers, %0d rows and a hop limit of %0d", case_name,
                     length, rows, hop_limit));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "mesh_random";
    trace = $test$plusargs("trace");
    $display("%s: %0dx%0d mesh, hop limit %0d", case_name, MESH_X, MESH_Y, HOP_LIMIT);
    cycle = 0;
    error_count = 0;
    serial_count = 0;
    packet_count = 0;
    delivered_count = 0;
    reset_mesh(1'b0);
    case (case_name)
      "chain_stream": run_chain_stream();
      "row_random": run_random(2500);
      "mesh_2x2_random": run_random(3000);
      "mesh_6x6_random": run_random(4000);
      "mesh_2x2_reset": run_reset();
      "zero_load_6x6": run_zero_load();
      "corner_farther_aged": if (needs_row(4, 1, 3)) run_corner_farther_aged();
      "corner_cut_last_slot": if (needs_row(4, 1, 3)) run_corner_cut_last_slot();
      "corner_unused_grant_turn": if (needs_row(6, 2, 4)) run_corner_unused_grant_turn();
      "corner_unused_grant_cut": if (needs_row(4, 2, 3)) run_corner_unused_grant_cut();
      "s1_top_stopped_local": if (needs_row(6, 2, 4)) run_s1_top_stopped_local();
      "ce_naive_promotion": if (needs_row(4, 1, 3)) run_ce_naive_promotion();
      "ce_lost_upstream": if (needs_row(6, 1, 3)) run_ce_lost_upstream();
      "ce_aged_local_stop": if (needs_row(6, 1, 4)) run_ce_aged_local_stop();
      "ce_token_twice": if (needs_row(5, 1, 4)) run_ce_token_twice();
      "r2_body_cut": if (needs_row(4, 1, 3)) run_r2_body_cut();
      "pipe_credit_taken": if (needs_row(4, 1, 3)) run_pipe_credit_taken();
      "pipe_vc_taken": if (needs_row(4, 1, 3)) run_pipe_vc_taken();
      "pipe_tail_outranked": if (needs_row(4, 1, 3)) run_pipe_tail_outranked();
      "pipe_forecast_lock": if (needs_row(4, 1, 3)) run_pipe_forecast_lock();
      "pipe_landing_missing": if (needs_row(4, 1, 3)) run_pipe_landing_missing();
      "pipe_body_turn": if (needs_row(4, 2, 3)) run_pipe_body_turn();
      "pipe_class_pending": run_pipe_class_pending();
      "mesh_pass_stream_starve": run_starve(0, 1, 1, MESH_X - 1, MAX_DATA_FLITS + 1);
      "mesh_pass_single_starve": run_starve(0, 1, 1, MESH_X - 1, 1);
      "mesh_pass_two_stream_starve": run_starve(0, 2, 2, MESH_X - 1, MAX_DATA_FLITS + 1);
      "mesh_stream_random_bound": run_stream_random_bound();
      "pipe_aged_due_token": if (needs_row(4, 1, 4)) run_pipe_aged_due_token();
      "pipe_handback_stream": if (needs_row(4, 1, 4)) run_pipe_handback_stream();
      "pipe_credit_setup": if (needs_row(4, 1, 3)) run_pipe_credit_setup();
      "pipe_due_token_cut": if (needs_row(4, 1, 3)) run_pipe_due_token_cut();
      "pipe_withheld_head_pass": if (needs_row(4, 1, 3)) run_pipe_withheld_head_pass();
      "pipe_return_setup_twice": if (needs_row(4, 1, 3)) run_pipe_return_setup_twice();
      "pipe_landed_skip": if (needs_row(4, 1, 1)) run_pipe_landed_skip();
      "pipe_aged_vs_passing_stream": if (needs_row(4, 1, 3)) run_pipe_aged_vs_passing_stream();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    if (error_count == 0) begin
      $display("PASS %s", case_name);
    end else begin
      report_errors();
      $display("%s: %0d errors", case_name, error_count);
      $display("FAIL %s", case_name);
    end
    $finish;
  end

  // Abort a hung case
  initial begin
    #(10 * 400000);
    $display("ERROR simulation time limit reached");
    $display("FAIL %s", case_name);
    $fatal(1);
  end

endmodule
