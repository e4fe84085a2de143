// Router testbench

module tb_router;
  import wp_pkg::*;

  parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT;

  // Router placed at (2,2) of a 6x6 mesh, so every input has legal traffic
  localparam int unsigned MESH_X = 6;
  localparam int unsigned MESH_Y = 6;
  localparam int unsigned NODE_ID = 14;
  localparam int unsigned MY_X = NODE_ID % MESH_X;
  localparam int unsigned MY_Y = NODE_ID / MESH_X;

  // Flit serial numbers ride in the head's side field, which the router never reads
  localparam int unsigned SERIAL_LSB = 216;
  localparam int unsigned SERIAL_W = 32;

  localparam int unsigned STARVE_LIMIT = 1000;
  localparam int unsigned HOTSPOT_CYCLES = 1500;
  localparam int unsigned DRAIN_LIMIT = 5000;
  localparam int unsigned MAX_ERRORS_SHOWN = 40;
  localparam bit BYPASS = HOP_LIMIT > 1;
  localparam logic [AGING_W-1:0] NEVER_AGED = '1;
  localparam int unsigned URGENCY_ROUNDS = 3;

  typedef struct packed {
    logic [31:0] serial;
    logic [31:0] packet;
    logic [31:0] inject_cycle;
    logic [PORT_W-1:0] in_port;
    logic [PORT_W-1:0] out_port;
    node_t dst;
    urgency_t urgency;
    logic passing;
    flit_t flit;
  } flit_rec_t;

  // Flit sent by a directed case from a router farther upstream, or only announced
  typedef struct {
    int unsigned port;
    int unsigned distance;
    bit drop;
    flit_rec_t record;
  } scripted_t;

  logic clk_noc;
  logic rst_noc_n;
  rtr_cfg_t regs_rtr_cfg;
  link_t [NUM_PORTS-1:0] link_rtr_flit;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] rtr_link_credit;
  link_t [NUM_PORTS-1:0] rtr_link_flit;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] link_rtr_credit;
  ssr_t [NUM_DIRS-1:0] rtr_link_ssr;
  ssr_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_ssr;
  ssr_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] upstream_ssr;
  ssr_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] stream_ssr;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] rtr_link_token;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] link_rtr_token;
  hint_t [NUM_DIRS-1:0] rtr_link_hint;
  hint_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] link_rtr_hint;

  wp_router #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .HOP_LIMIT(HOP_LIMIT)
  ) u_router (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .router_x(coord_t'(MY_X)),
      .router_y(coord_t'(MY_Y)),
      .regs_rtr_cfg(regs_rtr_cfg),
      .link_rtr_flit(link_rtr_flit),
      .rtr_link_credit(rtr_link_credit),
      .rtr_link_flit(rtr_link_flit),
      .link_rtr_credit(link_rtr_credit),
      .rtr_link_ssr(rtr_link_ssr),
      .link_rtr_ssr(link_rtr_ssr),
      .rtr_link_token(rtr_link_token),
      .link_rtr_token(link_rtr_token),
      .rtr_link_hint(rtr_link_hint),
      .link_rtr_hint(link_rtr_hint)
  );

  // The neighbours upstream send no latency hints in these cases
  assign link_rtr_hint = '0;

  // Merge the requests of the default upstream with those of the directed streams
  assign link_rtr_ssr = upstream_ssr | stream_ssr;

  // Clock
  initial clk_noc = 1'b0;
  always #5 clk_noc = ~clk_noc;

  // Scoreboard state
  int unsigned cycle;
  int unsigned error_count;
  int unsigned serial_count;
  int unsigned packet_count;
  int unsigned delivered_count;
  string case_name;

  flit_rec_t outstanding[int unsigned];
  flit_rec_t pending_q[NUM_PORTS][NUM_VCS][$];
  int unsigned order_q[NUM_PORTS][NUM_VCS][$];
  int unsigned front_since[NUM_PORTS][NUM_VCS];
  bit starve_reported[NUM_PORTS][NUM_VCS];

  // Upstream side: credits the testbench holds for each router input
  int unsigned up_credit[NUM_PORTS][NUM_VCS];
  int unsigned send_rate[NUM_PORTS];

  // Downstream side: the testbench's buffer behind each router output
  int unsigned occupancy[NUM_PORTS][NUM_VCS];
  int unsigned release_q[NUM_PORTS][NUM_VCS][$];
  int unsigned last_release[NUM_PORTS][NUM_VCS];
  int unsigned release_delay_max[NUM_PORTS];
  bit hold_credit[NUM_PORTS][NUM_VCS];
  int unsigned hold_allowance[NUM_PORTS][NUM_VCS];
  int unsigned received[NUM_PORTS][NUM_VCS];
  int unsigned credit_used[NUM_PORTS][NUM_VCS];

  // Landing tokens of the downstream routers, as the router under test holds them
  bit token_held[NUM_DIRS][NUM_VCS];
  bit token_at_setup[NUM_DIRS][NUM_VCS];
  bit landing_used[NUM_DIRS][NUM_VCS];
  bit pass_next[NUM_DIRS];
  ssr_t [NUM_DIRS-1:0] ssr_prev;
  bit ssr_prev_valid;
  int unsigned seen_token_pass;
  int unsigned seen_token_cut;
  int unsigned leave_cycle[int unsigned];

  // Upstream side: each flit is announced by a one-hop setup request in the cycle before it
  link_t [NUM_PORTS-1:0] staged;
  int open_packet[NUM_PORTS][NUM_VCS];
  scripted_t script_q[$];
  int unsigned requests_seen;
  int unsigned leave_delay[int unsigned];

  // Head-of-line bound: credits the router can see and eligible cycles lost per input VC
  int unsigned credit_seen[NUM_PORTS][NUM_VCS];
  int unsigned credit_sent[NUM_PORTS][NUM_VCS];
  int unsigned lost_cycles[NUM_PORTS][NUM_VCS];
  int unsigned lost_serial[NUM_PORTS][NUM_VCS];
  int unsigned longest_loss;

  // Aging: eligible cycles lost by each front flit since it became the front, and at its grant
  int unsigned wait_total[NUM_PORTS][NUM_VCS];
  int unsigned wait_serial[NUM_PORTS][NUM_VCS];
  int unsigned wait_at_grant[int unsigned];
  bit aged_request[int unsigned];
  bit check_aged;

  // Starvation watchdog limit, raised by the cases with the largest aging threshold
  int unsigned starve_limit = STARVE_LIMIT;

  // Router-like upstream of the directed streams
  flit_rec_t stream_q[NUM_PORTS][NUM_VCS][$];

  // Landing tokens the upstream neighbours hold for the router's mesh inputs. A token used now
  // is counted back at the coming edge, so the count can drop below zero until then.
  int up_token[NUM_DIRS][NUM_VCS];

  // Cycle in which a passing tail left. The router releases its output VC only at the end of
  // that cycle, so the VC is still held in that setup cycle.
  int unsigned pass_tail_cycle[NUM_PORTS][NUM_VCS];

  // Claim watch: one head whose lost claims are counted. A claim is lost when a head of another
  // packet is granted on the output VC in a setup cycle that the watched head loses while
  // eligible, and the watched head is not eligible in the next setup cycle.
  int claim_serial;
  int unsigned claim_port;
  int unsigned claim_vc;
  int unsigned claim_out;
  int unsigned claim_distance;
  int unsigned claims_total;
  int unsigned claims_aged;
  int unsigned claim_trace_lines;
  int unsigned wait_before[NUM_PORTS][NUM_VCS];
  bit claim_eligible;
  bit claim_lost;
  bit claim_pending;
  bit claim_pending_aged;
  int unsigned stream_cuts;
  ssr_t claim_request_prev;
  int unsigned pass_idle;

  function automatic int unsigned advertised_in(int unsigned port);
    return (port == PORT_LOCAL) ? VC_DEPTH : mesh_credits(HOP_LIMIT);
  endfunction

  function automatic int unsigned advertised_out(int unsigned port);
    return (port == PORT_LOCAL) ? EJECT_DEPTH : mesh_credits(HOP_LIMIT);
  endfunction

  function automatic string port_name(int unsigned port);
    case (port)
      PORT_NORTH: return "north";
      PORT_EAST: return "east";
      PORT_SOUTH: return "south";
      PORT_WEST: return "west";
      PORT_LOCAL: return "local";
      default: return "?";
    endcase
  endfunction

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

  // Distance to the planned stop on a mesh output: hop limit, turn or destination
  function automatic int unsigned planned_hops(int unsigned dir, int unsigned dst);
    int x = MY_X;
    int y = MY_Y;
    int unsigned hops = 0;
    int unsigned here;
    do begin
      case (dir)
        PORT_NORTH: y++;
        PORT_EAST: x++;
        PORT_SOUTH: y--;
        default: x--;
      endcase
      hops++;
      here = y * MESH_X + x;
    end while (hops < HOP_LIMIT && xy_port(here, dst) == dir);
    return hops;
  endfunction

  // Pick a destination that XY routing can bring in on this input
  function automatic int unsigned legal_dst(int unsigned in_port);
    int unsigned dst_x;
    int unsigned dst_y;
    case (in_port)
      PORT_WEST: begin
        dst_x = $urandom_range(MESH_X - 1, MY_X);
        dst_y = $urandom_range(MESH_Y - 1, 0);
      end
      PORT_EAST: begin
        dst_x = $urandom_range(MY_X, 0);
        dst_y = $urandom_range(MESH_Y - 1, 0);
      end
      PORT_SOUTH: begin
        dst_x = MY_X;
        dst_y = $urandom_range(MESH_Y - 1, MY_Y);
      end
      PORT_NORTH: begin
        dst_x = MY_X;
        dst_y = $urandom_range(MY_Y, 0);
      end
      default: begin
        dst_x = $urandom_range(MESH_X - 1, 0);
        dst_y = $urandom_range(MESH_Y - 1, 0);
      end
    endcase
    return dst_y * MESH_X + dst_x;
  endfunction

  // Pick a destination on one output, legal for the given input
  function automatic int unsigned dst_toward(int unsigned in_port, int unsigned out_port);
    int unsigned dst;
    for (int unsigned attempt = 0; attempt < 1000; attempt++) begin
      dst = legal_dst(in_port);
      if (xy_port(NODE_ID, dst) == out_port) return dst;
    end
    fail($sformatf("no destination from %s toward %s", port_name(in_port), port_name(out_port)));
    return NODE_ID;
  endfunction

  // Pick a destination on one output whose flit stops at the next router, so it needs a credit
  function automatic int unsigned dst_next_stop(int unsigned in_port, int unsigned out_port);
    int unsigned dst;
    for (int unsigned attempt = 0; attempt < 1000; attempt++) begin
      dst = dst_toward(in_port, out_port);
      if (out_port == PORT_LOCAL || planned_hops(out_port, dst) == 1) return dst;
    end
    fail($sformatf("no one-hop destination toward %s", port_name(out_port)));
    return dst;
  endfunction

  // First setup cycle of a flit written in its injection cycle. A landing flit is allocated in its
  // traversal cycle. A flit from the node joins allocation in the cycle after its write when
  // allocation runs ahead.
  function automatic int unsigned first_setup(flit_rec_t record);
    return record.inject_cycle + ((BYPASS && record.in_port == PORT_LOCAL) ? 2 : 1);
  endfunction

  // Setup request of an upstream router for a flit that stops here. A body flit carries random
  // destination bits, which the router must ignore.
  function automatic ssr_t upstream_request(flit_rec_t record, int unsigned hops);
    ssr_t request;
    request = '0;
    request.valid = 1'b1;
    request.hops = hops_t'(hops);
    request.vc = record.flit.vc;
    request.head = record.flit.head;
    request.tail = record.flit.tail;
    request.urgency = record.urgency;
    if (record.flit.head) begin
      request.dst_x = coord_t'(record.dst % MESH_X);
      request.dst_y = coord_t'(record.dst / MESH_X);
    end else begin
      request.dst_x = coord_t'($urandom_range(MESH_X - 1, 0));
      request.dst_y = coord_t'($urandom_range(MESH_Y - 1, 0));
    end
    return request;
  endfunction

  function automatic logic [FLIT_DATA_W-1:0] random_payload();
    logic [FLIT_DATA_W-1:0] payload;
    for (int unsigned word = 0; word < FLIT_DATA_W / 32; word++) begin
      payload[word*32+:32] = $urandom;
    end
    return payload;
  endfunction

  // Queue one packet at an input
  function automatic void make_packet(int unsigned in_port, int unsigned vc, int unsigned dst,
                                      int unsigned length, int unsigned urgency = 0);
    flit_rec_t record;
    head_t head;
    packet_count++;
    for (int unsigned index = 0; index < length; index++) begin
      record = '0;
      record.serial = serial_count++;
      record.packet = packet_count;
      record.in_port = PORT_W'(in_port);
      record.out_port = PORT_W'(xy_port(NODE_ID, dst));
      record.dst = node_t'(dst);
      record.urgency = urgency_t'(urgency);
      record.flit.vc = vc_t'(vc);
      record.flit.head = (index == 0);
      record.flit.tail = (index == length - 1);
      if (index == 0) begin
        head = payload_to_head(random_payload());
        head.dst = node_t'(dst);
        head.src = node_t'($urandom_range(MESH_X * MESH_Y - 1, 0));
        head.tclass = class_of_vc(vc_t'(vc));
        head.mtype = msg_type_e'({vc[0], 1'($urandom_range(1, 0))});
        head.data_flits = DATA_FLITS_W'(length - 1);
        head.urgency = URGENCY_W'(urgency);
        head.inject_time = TIME_W'(cycle);
        record.flit.payload = head_to_payload(head);
      end else begin
        record.flit.payload = random_payload();
      end
      record.flit.payload[SERIAL_LSB+:SERIAL_W] = record.serial;
      pending_q[in_port][vc].push_back(record);
    end
  endfunction

  // A request may carry the aged bit only after its flit lost T + 1 eligible cycles. The bit is set
  // at the end of the cycle of the last loss, so the losses before the setup cycle of the request
  // must reach T + 1.
  function automatic void check_aged_request(int unsigned serial, int unsigned vc,
                                             int unsigned out_port);
    int unsigned threshold = regs_rtr_cfg.aging_threshold[vc/2];
    int unsigned losses = wait_at_grant.exists(serial) ? wait_at_grant[serial] : 0;
    if (check_aged && losses <= threshold) begin
      fail($sformatf("%s setup request vc%0d of flit %0d is aged after %0d lost cycles (threshold %0d)",
                     port_name(out_port), vc, serial, losses, threshold));
    end
  endfunction

  // Check one flit leaving the router against the reference model
  function automatic void check_output(int unsigned out_port, flit_t flit);
    int unsigned serial = flit.payload[SERIAL_LSB+:SERIAL_W];
    flit_rec_t   record;
    int unsigned in_port;
    int unsigned vc = flit.vc;
    int unsigned release_at;
    bit passed;
    if ($isunknown(flit)) begin
      fail($sformatf("flit with unknown bits: %h", flit));
      return;
    end
    if (!outstanding.exists(serial)) begin
      fail($sformatf(
           "%s output vc%0d: flit serial %0d was never sent or left twice",
           port_name(
               out_port
           ),
           vc,
           serial
           ));
      return;
    end
    record = outstanding[serial];
    outstanding.delete(serial);
    in_port = record.in_port;

    // A flit sent to pass leaves in its traversal cycle, or else it was cut short and written here
    passed = record.passing && cycle == record.inject_cycle;
    if (!passed && cycle <= first_setup(record)) begin
      fail($sformatf("flit %0d from %s left in cycle %0d, written in cycle %0d", serial,
                     port_name(in_port), cycle, record.inject_cycle));
    end
    if (out_port != record.out_port) begin
      fail($sformatf(
           "flit %0d (packet %0d) left on %s, XY route is %s",
           serial,
           record.packet,
           port_name(
               out_port
           ),
           port_name(
               record.out_port
           )
           ));
    end
    if (flit !== record.flit) begin
      fail($sformatf(
           "flit %0d left on vc%0d head %0b tail %0b, sent vc%0d head %0b tail %0b%s",
           serial,
           flit.vc,
           flit.head,
           flit.tail,
           record.flit.vc,
           record.flit.head,
           record.flit.tail,
           (flit.payload !== record.flit.payload) ? ", payload changed" : ""
           ));
    end

    // Order per input VC
    if (order_q[in_port][record.flit.vc].size() == 0 ||
        order_q[in_port][record.flit.vc][0] != serial) begin
      fail($sformatf(
           "flit %0d from %s vc%0d left out of order", serial, port_name(in_port), record.flit.vc));
      foreach (order_q[in_port][record.flit.vc][position]) begin
        if (order_q[in_port][record.flit.vc][position] == serial) begin
          order_q[in_port][record.flit.vc].delete(position);
          break;
        end
      end
    end else begin
      void'(order_q[in_port][record.flit.vc].pop_front());
    end
    front_since[in_port][record.flit.vc] = cycle;

    // Packets contiguous per output VC
    if (flit.head) begin
      if (open_packet[out_port][vc] >= 0) begin
        fail($sformatf(
             "%s vc%0d: head of packet %0d inside packet %0d",
             port_name(
                 out_port
             ),
             vc,
             record.packet,
             open_packet[out_port][vc]
             ));
      end
      open_packet[out_port][vc] = flit.tail ? -1 : int'(record.packet);
    end else begin
      if (open_packet[out_port][vc] != int'(record.packet)) begin
        fail($sformatf(
             "%s vc%0d: body flit of packet %0d while packet %0d is open",
             port_name(
                 out_port
             ),
             vc,
             record.packet,
             open_packet[out_port][vc]
             ));
      end
      if (flit.tail) open_packet[out_port][vc] = -1;
    end

    leave_cycle[serial] = cycle;
    leave_delay[serial] = cycle - record.inject_cycle;
    received[out_port][vc]++;
    delivered_count++;
    if (passed && flit.tail && !flit.head) pass_tail_cycle[out_port][vc] = cycle;

    // Note a head of another packet on the watched output VC, granted in the setup cycle before.
    // No head may pass the router while the watched head is aged.
    if (claim_serial >= 0 && serial != claim_serial && out_port == claim_out &&
        vc == claim_vc && flit.head && outstanding.exists(claim_serial)) begin
      if (claim_lost) begin
        claim_pending = 1'b1;
        claim_pending_aged = wait_before[claim_port][claim_vc] >
            regs_rtr_cfg.aging_threshold[claim_vc/2];
      end
      if (passed && wait_before[claim_port][claim_vc] > regs_rtr_cfg.aging_threshold[claim_vc/2])
      begin
        fail($sformatf("stream head %0d passed on %s vc%0d while the %s head waited aged", serial,
                       port_name(out_port), vc, port_name(claim_port)));
      end
    end
    if (record.passing && !passed) stream_cuts++;

    // Check the setup request of the flit and take its credit or landing token. A passing flit
    // was requested upstream and stops at the next router on a credit.
    if (BYPASS && out_port < NUM_DIRS && !passed) begin
      if (ssr_prev_valid && ssr_prev[out_port].valid === 1'b1 && ssr_prev[out_port].aged === 1'b1 &&
          ssr_prev[out_port].vc == flit.vc) begin
        aged_request[serial] = 1'b1;
        check_aged_request(serial, vc, out_port);
      end
      if (!ssr_prev_valid || ssr_prev[out_port].valid !== 1'b1) begin
        fail($sformatf("flit %0d left on %s with no setup request", serial, port_name(out_port)));
      end else if (ssr_prev[out_port].vc != flit.vc || ssr_prev[out_port].head != flit.head ||
                   ssr_prev[out_port].tail != flit.tail) begin
        fail($sformatf("flit %0d on %s does not match its setup request", serial,
                       port_name(out_port)));
      end else if (ssr_prev[out_port].hops > 1) begin
        if (pass_next[out_port]) begin
          seen_token_pass++;
          return;
        end
        seen_token_cut++;
        landing_used[out_port][vc] = 1'b1;
        occupancy[out_port][vc]++;
        release_at = cycle + $urandom_range(release_delay_max[out_port], 0);
        if (release_at > last_release[out_port][vc]) last_release[out_port][vc] = release_at;
        release_q[out_port][vc].push_back(last_release[out_port][vc]);
        return;
      end
    end

    // Downstream buffer space
    occupancy[out_port][vc]++;
    credit_used[out_port][vc]++;
    if (occupancy[out_port][vc] - ((out_port < NUM_DIRS) ? landing_used[out_port][vc] : 0) >
        advertised_out(out_port)) begin
      fail($sformatf(
           "%s vc%0d: flit %0d arrived at a full buffer (%0d slots)",
           port_name(
               out_port
           ),
           vc,
           serial,
           advertised_out(
               out_port
           )
           ));
    end
    release_at = cycle + $urandom_range(release_delay_max[out_port], 0);
    if (release_at > last_release[out_port][vc]) last_release[out_port][vc] = release_at;
    release_q[out_port][vc].push_back(last_release[out_port][vc]);
  endfunction

  // Check the setup requests of this cycle and act as the next router on each mesh output
  function automatic void take_requests(output logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_next);
    int unsigned serial;
    int unsigned planned;
    bit matched;
    bit hops_ok;
    int early;
    string problem;
    flit_rec_t record;
    ssr_t request;
    token_next = '0;
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        token_at_setup[dir][channel] = token_held[dir][channel];
      end
      request = rtr_link_ssr[dir];
      pass_next[dir] = 1'b0;
      if ($isunknown(request.valid)) begin
        fail($sformatf("%s setup request valid is unknown", port_name(dir)));
        continue;
      end
      if (!request.valid) continue;
      if (!BYPASS) begin
        fail($sformatf("%s setup request driven with a hop limit of one", port_name(dir)));
        continue;
      end
      if ($isunknown(request)) begin
        fail($sformatf("%s setup request has unknown fields", port_name(dir)));
        continue;
      end

      // The request belongs to a flit at the head of an input VC routed to this output, past its
      // first setup cycle, with the packet's urgency and destination, and with its planned hops
      // when the router holds the landing token and 1 hop otherwise
      requests_seen++;
      matched = 1'b0;
      hops_ok = 1'b0;
      early = -1;
      problem = "";
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (order_q[port][request.vc].size() == 0) continue;
        serial = order_q[port][request.vc][0];
        if (!outstanding.exists(serial)) continue;
        record = outstanding[serial];
        if (record.out_port != dir || record.flit.head != request.head ||
            record.flit.tail != request.tail) begin
          continue;
        end
        if (record.inject_cycle + 1 > cycle) continue;
        if (first_setup(record) > cycle) begin
          early = int'(serial);
          continue;
        end
        if (request.urgency != record.urgency) begin
          problem = $sformatf("urgency %0d, packet urgency %0d", request.urgency, record.urgency);
          continue;
        end
        if (request.head && (request.dst_x != coord_t'(record.dst % MESH_X) ||
                             request.dst_y != coord_t'(record.dst / MESH_X))) begin
          problem = $sformatf("destination (%0d,%0d), head to (%0d,%0d)", request.dst_x,
                              request.dst_y, record.dst % MESH_X, record.dst / MESH_X);
          continue;
        end
        matched = 1'b1;
        planned = planned_hops(dir, record.dst);
        if (planned > 1 && token_held[dir][request.vc]) begin
          if (request.hops == planned) hops_ok = 1'b1;
        end else if (request.hops == 1) begin
          hops_ok = 1'b1;
        end
      end
      if (!matched) begin
        if (problem != "") begin
          fail($sformatf("%s setup request vc%0d: %s", port_name(dir), request.vc, problem));
        end else if (early >= 0) begin
          fail($sformatf("%s setup request vc%0d for flit %0d before its first setup cycle %0d",
                         port_name(dir), request.vc, early, first_setup(outstanding[early])));
        end else begin
          fail($sformatf("%s setup request vc%0d head %0b tail %0b matches no waiting flit",
                         port_name(dir), request.vc, request.head, request.tail));
        end
        continue;
      end
      if (!hops_ok) begin
        fail($sformatf("%s setup request vc%0d with %0d hops, landing token %0b", port_name(dir),
                       request.vc, request.hops, token_held[dir][request.vc]));
      end

      // Passing the next router: let it pass and return the token at once, or cut it short
      if (request.hops > 1) begin
        token_held[dir][request.vc] = 1'b0;
        if ($urandom_range(1, 0) == 1) begin
          pass_next[dir] = 1'b1;
          token_next[dir][request.vc] = 1'b1;
          token_held[dir][request.vc] = 1'b1;
        end
      end
    end
  endfunction

  // Consecutive eligible cycles a flit may lose, one less than N(c) of the head-of-line bound of
  // the router design. Allocation one cycle ahead lets each of the P * V + 1 picks from the first
  // aged cycle on cost two cycles.
  function automatic int unsigned loss_bound(int unsigned tclass);
    int unsigned picks = NUM_PORTS * NUM_VCS;
    return regs_rtr_cfg.aging_threshold[tclass] + 1 + (BYPASS ? 2 * (picks + 1) : picks);
  endfunction

  // Replay the setup cycle before the one that ended: a head flit with a credit and a free or
  // own output VC that is not granted loses an eligible cycle, and it may lose at most
  // loss_bound of them in a row
  function automatic void check_head_bound();
    int unsigned setup = cycle - 1;
    int unsigned serial;
    int unsigned out_port;
    int unsigned limit;
    flit_rec_t record;
    bit eligible;
    bit granted;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        eligible = 1'b0;
        granted  = 1'b0;
        if (order_q[port][channel].size() != 0) begin
          serial   = order_q[port][channel][0];
          record   = outstanding[serial];
          out_port = record.out_port;
          for (int unsigned leave = 0; leave < NUM_PORTS; leave++) begin
            if (rtr_link_flit[leave].valid === 1'b1 &&
                rtr_link_flit[leave].flit.payload[SERIAL_LSB+:SERIAL_W] == serial) begin
              granted = 1'b1;
            end
          end
          eligible = record.inject_cycle + 1 <= setup && (advertised_out(out_port) +
              credit_seen[out_port][channel] > credit_used[out_port][channel] ||
              (BYPASS && out_port < NUM_DIRS && planned_hops(out_port, record.dst) > 1 &&
               token_at_setup[out_port][channel])) &&
              (open_packet[out_port][channel] < 0 ||
               open_packet[out_port][channel] == int'(record.packet)) &&
              !(record.flit.head && pass_tail_cycle[out_port][channel] == setup);
          if (lost_serial[port][channel] != serial) lost_cycles[port][channel] = 0;
          lost_serial[port][channel] = serial;
          if (wait_serial[port][channel] != serial) wait_total[port][channel] = 0;
          wait_serial[port][channel] = serial;
          if (granted) wait_at_grant[serial] = wait_total[port][channel];
        end
        wait_before[port][channel] = wait_total[port][channel];
        if (claim_serial >= 0 && port == claim_port && channel == claim_vc) begin
          if (claim_pending && !eligible) begin
            claims_total++;
            if (claim_pending_aged) claims_aged++;
          end
          claim_pending = 1'b0;
          claim_eligible = eligible;
          claim_lost = eligible && !granted;
        end
        if (eligible && !granted) begin
          lost_cycles[port][channel]++;
          wait_total[port][channel]++;
          if (lost_cycles[port][channel] > longest_loss) longest_loss = lost_cycles[port][channel];
          limit = loss_bound(channel / 2);
          if (lost_cycles[port][channel] == limit + 1) begin
            fail($sformatf(
                 "%s input vc%0d: flit %0d lost %0d eligible cycles in a row (bound %0d)",
                 port_name(
                     port
                 ),
                 channel,
                 serial,
                 limit + 1,
                 limit
                 ));
          end
        end else begin
          lost_cycles[port][channel] = 0;
        end
      end
    end
  endfunction

  // Print the setup cycle before the one that ended for the watched head: the request from the
  // west neighbour, the head's state and the flit it put on the output
  function automatic void trace_claim();
    string request = "none";
    string sent = "nothing";
    string state = "not eligible";
    int unsigned serial;
    if (claim_serial >= 0 && outstanding.exists(claim_serial) && claim_trace_lines != 0) begin
      if (claim_request_prev.valid) begin
        request = $sformatf("vc%0d %s hops %0d", claim_request_prev.vc,
                            flit_kind(claim_request_prev.head, claim_request_prev.tail),
                            claim_request_prev.hops);
      end
      if (rtr_link_flit[claim_out].valid === 1'b1) begin
        serial = rtr_link_flit[claim_out].flit.payload[SERIAL_LSB+:SERIAL_W];
        sent = $sformatf("flit %0d vc%0d %s", serial, rtr_link_flit[claim_out].flit.vc,
                         flit_kind(rtr_link_flit[claim_out].flit.head,
                                   rtr_link_flit[claim_out].flit.tail));
        if (outstanding.exists(serial) && outstanding[serial].passing &&
            outstanding[serial].inject_cycle == cycle) begin
          sent = {sent, " in bypass"};
        end
      end
      if (claim_lost) state = "eligible and lost";
      else if (claim_eligible) state = "eligible";
      if (wait_before[claim_port][claim_vc] > regs_rtr_cfg.aging_threshold[claim_vc/2]) begin
        state = {state, ", aged"};
      end
      $display("%s: setup %0d: west request %s, watched head %s after %0d losses, %s output sent %s",
               case_name, cycle - 1, request, state, wait_before[claim_port][claim_vc],
               port_name(claim_out), sent);
      claim_trace_lines--;
    end
    claim_request_prev = link_rtr_ssr[PORT_WEST][claim_distance-1];
  endfunction

  function automatic string flit_kind(logic head, logic tail);
    if (head && tail) return "single";
    if (head) return "head";
    if (tail) return "tail";
    return "body";
  endfunction

  // One clock edge: observe the cycle that ended, then drive the next one
  function automatic void step();
    logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_next;
    logic [NUM_DIRS-1:0][NUM_VCS-1:0] token_next;
    ssr_t [NUM_DIRS-1:0][HOP_LIMIT-1:0] ssr_next;
    link_t [NUM_PORTS-1:0] flit_next;
    int unsigned candidates[$];
    int unsigned vc;
    scripted_t script;

    check_head_bound();
    trace_claim();

    // Observe outputs
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if ($isunknown(rtr_link_flit[port].valid)) begin
        fail($sformatf("%s output valid is unknown", port_name(port)));
      end else if (rtr_link_flit[port].valid) begin
        check_output(port, rtr_link_flit[port].flit);
      end else if (BYPASS && port < NUM_DIRS && ssr_prev_valid && ssr_prev[port].valid === 1'b1) begin
        fail($sformatf("%s setup request with no upstream competitor was not granted",
                       port_name(port)));
      end
    end

    // Take back the landing tokens that upstream neighbours lent to passing flits
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      if ($isunknown(rtr_link_token[dir]) || $isunknown(rtr_link_hint[dir].valid)) begin
        fail($sformatf("%s token return or hint is unknown", port_name(dir)));
        continue;
      end
      if (!BYPASS && rtr_link_hint[dir].valid) begin
        fail($sformatf("%s hint driven with a hop limit of one", port_name(dir)));
      end
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (!rtr_link_token[dir][channel]) continue;
        if (!BYPASS || up_token[dir][channel] >= 1) begin
          fail($sformatf("%s input vc%0d returns a landing token that was never spent",
                         port_name(dir), channel));
        end else begin
          up_token[dir][channel]++;
        end
      end
    end

    // Act as the next router for this cycle's setup requests
    take_requests(token_next);
    ssr_prev = rtr_link_ssr;
    ssr_prev_valid = 1'b1;

    // Count returned credits
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if ($isunknown(rtr_link_credit[port][channel])) begin
          fail($sformatf("%s input vc%0d credit is unknown", port_name(port), channel));
        end else if (rtr_link_credit[port][channel]) begin
          up_credit[port][channel]++;
          if (up_credit[port][channel] > advertised_in(port)) begin
            fail($sformatf(
                 "%s input vc%0d: credit returned beyond the %0d advertised",
                 port_name(
                     port
                 ),
                 channel,
                 advertised_in(
                     port
                 )
                 ));
            up_credit[port][channel] = advertised_in(port);
          end
        end
      end
    end

    // Return downstream credits, at most one per VC per cycle
    credit_next = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (release_q[port][channel].size() != 0 && release_q[port][channel][0] <= cycle &&
            (!hold_credit[port][channel] || hold_allowance[port][channel] != 0)) begin
          void'(release_q[port][channel].pop_front());
          if (hold_credit[port][channel]) hold_allowance[port][channel]--;
          occupancy[port][channel]--;

          // Refill the landing reserve before returning a credit
          if (port < NUM_DIRS && landing_used[port][channel]) begin
            landing_used[port][channel] = 1'b0;
            token_next[port][channel] = 1'b1;
            token_held[port][channel] = 1'b1;
          end else begin
            credit_next[port][channel] = 1'b1;
          end
        end
        credit_seen[port][channel] = credit_sent[port][channel];
        credit_sent[port][channel] += credit_next[port][channel];
      end
    end
    link_rtr_credit <= credit_next;
    link_rtr_token  <= token_next;

    // Send the flits announced last cycle, then pick and announce at most one per input
    flit_next = staged;
    ssr_next  = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      staged[port] = '0;
      candidates.delete();

      // Send a scripted flit first, from its own distance
      if (script_q.size() != 0 && script_q[0].port == port) begin
        script = script_q.pop_front();
        ssr_next[port][script.distance-1] = upstream_request(script.record, script.distance);
        if (!script.drop) begin
          script.record.inject_cycle = cycle + 2;
          staged[port].valid = 1'b1;
          staged[port].flit = script.record.flit;
          outstanding[script.record.serial] = script.record;
          if (order_q[port][script.record.flit.vc].size() == 0) begin
            front_since[port][script.record.flit.vc] = cycle + 2;
          end
          order_q[port][script.record.flit.vc].push_back(script.record.serial);
          up_credit[port][script.record.flit.vc]--;
        end
        continue;
      end

      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (pending_q[port][channel].size() != 0 && up_credit[port][channel] != 0) begin
          candidates.push_back(channel);
        end
      end
      if (candidates.size() != 0 && $urandom_range(99, 0) < send_rate[port]) begin
        vc = candidates[$urandom_range(candidates.size()-1, 0)];
        pending_q[port][vc][0].inject_cycle = cycle + 2;
        staged[port].valid = 1'b1;
        staged[port].flit = pending_q[port][vc][0].flit;
        if (BYPASS && port < NUM_DIRS) begin
          ssr_next[port][0] = upstream_request(pending_q[port][vc][0], 1);
        end
        outstanding[pending_q[port][vc][0].serial] = pending_q[port][vc][0];
        if (order_q[port][vc].size() == 0) front_since[port][vc] = cycle + 2;
        order_q[port][vc].push_back(pending_q[port][vc][0].serial);
        void'(pending_q[port][vc].pop_front());
        up_credit[port][vc]--;
      end
    end
    link_rtr_flit <= flit_next;
    upstream_ssr  <= ssr_next;

    // Starvation watchdog per input VC
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (order_q[port][channel].size() != 0 && cycle > front_since[port][channel] + starve_limit
            && !starve_reported[port][channel]) begin
          starve_reported[port][channel] = 1'b1;
          fail($sformatf(
               "%s input vc%0d: flit %0d waited over %0d cycles",
               port_name(
                   port
               ),
               channel,
               order_q[port][channel][0],
               starve_limit
               ));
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
      link_rtr_flit   <= '0;
      link_rtr_credit <= '0;
      link_rtr_token  <= '0;
      upstream_ssr    <= '0;
    end
  end

  // Stimulus changes between steps, on the falling edge
  task automatic tick();
    @(negedge clk_noc);
  endtask

  function automatic int unsigned pending_total();
    int unsigned total = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        total += pending_q[port][channel].size();
      end
    end
    return total;
  endfunction

  // Wait until every queued flit has left the router
  task automatic drain(string phase);
    int unsigned start = cycle;
    while ((pending_total() != 0 || outstanding.size() != 0 || script_q.size() != 0) &&
           cycle < start + DRAIN_LIMIT) begin
      tick();
    end
    if (pending_total() != 0 || outstanding.size() != 0) begin
      fail($sformatf(
           "%s: %0d flits queued and %0d in the router after %0d cycles",
           phase,
           pending_total(),
           outstanding.size(),
           DRAIN_LIMIT
           ));
    end
  endtask

  // Final checks: every credit back on both sides
  task automatic final_checks();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        hold_credit[port][channel] = 1'b0;
      end
    end
    drain("final drain");
    repeat (40) tick();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (up_credit[port][channel] != advertised_in(port)) begin
          fail($sformatf(
               "%s input vc%0d: %0d of %0d credits returned after drain",
               port_name(
                   port
               ),
               channel,
               up_credit[port][channel],
               advertised_in(
                   port
               )
               ));
        end
        if (port < NUM_DIRS && BYPASS && up_token[port][channel] != 1) begin
          fail($sformatf("%s input vc%0d: landing token not returned after drain",
                         port_name(port), channel));
        end
        if (port < NUM_DIRS && BYPASS && (!token_held[port][channel] || landing_used[port][channel])) begin
          fail($sformatf("%s output vc%0d: landing token not back after drain", port_name(port),
                         channel));
        end
        if (occupancy[port][channel] != 0) begin
          fail($sformatf(
               "%s output vc%0d: %0d credits not returned by the testbench",
               port_name(
                   port
               ),
               channel,
               occupancy[port][channel]
               ));
        end
        if (open_packet[port][channel] >= 0) begin
          fail($sformatf(
               "%s output vc%0d: packet %0d has no tail",
               port_name(
                   port
               ),
               channel,
               open_packet[port][channel]
               ));
        end
      end
    end
  endtask

  task automatic reset_router(bit offer_first);
    running = 1'b0;
    rst_noc_n = 1'b0;
    regs_rtr_cfg = '0;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'($urandom_range(32, 4));
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'($urandom_range(64, 8));
    outstanding.delete();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      send_rate[port] = 100;
      release_delay_max[port] = 0;
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        up_credit[port][channel] = advertised_in(port);
        occupancy[port][channel] = 0;
        last_release[port][channel] = 0;
        hold_credit[port][channel] = 1'b0;
        hold_allowance[port][channel] = 0;
        received[port][channel] = 0;
        credit_used[port][channel] = 0;
        credit_seen[port][channel] = 0;
        credit_sent[port][channel] = 0;
        lost_cycles[port][channel] = 0;
        lost_serial[port][channel] = '1;
        wait_total[port][channel] = 0;
        wait_serial[port][channel] = '1;
        stream_q[port][channel].delete();
        open_packet[port][channel] = -1;
        front_since[port][channel] = 0;
        pending_q[port][channel].delete();
        order_q[port][channel].delete();
        script_q.delete();
        release_q[port][channel].delete();
        starve_reported[port][channel] = 1'b0;
        pass_tail_cycle[port][channel] = '1;
        if (port < NUM_DIRS) begin
          up_token[port][channel] = 1;
          token_held[port][channel] = BYPASS;
          token_at_setup[port][channel] = BYPASS;
          landing_used[port][channel] = 1'b0;
        end
      end
      if (port < NUM_DIRS) pass_next[port] = 1'b0;
    end
    ssr_prev_valid = 1'b0;
    staged = '0;
    stream_ssr = '0;
    check_aged = 1'b0;
    claim_serial = -1;
    claim_distance = 1;
    claim_trace_lines = 0;
    claim_eligible = 1'b0;
    claim_lost = 1'b0;
    claim_pending = 1'b0;
    claim_request_prev = '0;
    repeat (5) begin
      @(negedge clk_noc);
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (rtr_link_flit[port].valid !== 1'b0 || rtr_link_credit[port] !== '0) begin
          fail($sformatf("%s port sends a flit or credit in reset", port_name(port)));
        end
      end
    end

    // Queue a packet on every input VC, so the first cycle after reset carries flits
    if (offer_first) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          make_packet(port, channel, legal_dst(port), $urandom_range(MAX_DATA_FLITS + 1, 1));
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

  // Nothing may leave the router: no flit, setup request, hint, credit or token
  function automatic void check_quiet(string when);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (rtr_link_flit[port].valid !== 1'b0 || rtr_link_credit[port] !== '0) begin
        fail($sformatf("%s port sends a flit or credit %s", port_name(port), when));
      end
    end
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      if (rtr_link_ssr[dir].valid !== 1'b0 || rtr_link_hint[dir].valid !== 1'b0 ||
          rtr_link_token[dir] !== '0) begin
        fail($sformatf("%s port sends a setup request, hint or token %s", port_name(dir), when));
      end
    end
  endfunction

  function automatic int unsigned flits_leaving();
    int unsigned count = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      count += int'(rtr_link_flit[port].valid === 1'b1);
    end
    return count;
  endfunction

  // Random packets on every input, with rates and credit delays changed in phases
  task automatic random_traffic(int unsigned packet_budget, int unsigned cycle_limit);
    int unsigned phase_end = 0;
    int unsigned start = cycle;
    while (packet_count < packet_budget && cycle < start + cycle_limit) begin
      if (cycle >= phase_end) begin
        phase_end = cycle + $urandom_range(600, 200);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          send_rate[port] = $urandom_range(3, 0) == 0 ? 100 : $urandom_range(100, 10);
          case ($urandom_range(
              3, 0
          ))
            0: release_delay_max[port] = 0;
            1: release_delay_max[port] = 3;
            2: release_delay_max[port] = 10;
            default: release_delay_max[port] = 30;
          endcase
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          if (pending_q[port][channel].size() < 2 && packet_count < packet_budget) begin
            make_packet(port, channel, legal_dst(port), $urandom_range(MAX_DATA_FLITS + 1, 1));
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

  // Case: random traffic on every input with random backpressure
  task automatic run_router_random();
    int unsigned packet_budget = 3000;
    int unsigned start = cycle;
    int unsigned keep;

    // Saturate the local output from every input VC, so unfair arbitration starves someone
    $display("router_random: every input VC toward the local output for %0d cycles",
             HOTSPOT_CYCLES);
    while (cycle < start + HOTSPOT_CYCLES) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          if (pending_q[port][channel].size() < 2) begin
            make_packet(port, channel, NODE_ID, $urandom_range(MAX_DATA_FLITS + 1, 1));
          end
        end
      end
      tick();
    end

    // Drop the packets not yet started, finish the others
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        keep = pending_q[port][channel].size();
        foreach (pending_q[port][channel][position]) begin
          if (pending_q[port][channel][position].flit.head) begin
            keep = position;
            break;
          end
        end
        while (pending_q[port][channel].size() > keep) begin
          void'(pending_q[port][channel].pop_back());
        end
      end
    end
    drain("hotspot");
    packet_budget += packet_count;
    start = cycle;
    random_traffic(packet_budget, 40000);
    final_checks();
    $display("router_random: longest run of lost eligible cycles %0d (bound %0d latency, %0d bulk)",
             longest_loss, loss_bound(CLASS_LATENCY), loss_bound(CLASS_BULK));
    $display("router_random: %0d packets, %0d flits delivered in %0d cycles", packet_count,
             delivered_count, cycle - start);
    if (BYPASS) begin
      $display("router_random: %0d flits let through the next router, %0d cut short onto its landing slot",
               seen_token_pass, seen_token_cut);
      if (seen_token_pass == 0 || seen_token_cut == 0) fail("landing tokens were not exercised");
    end
  endtask

  // Wait for a number of flits on one output VC
  task automatic wait_received(int unsigned port, int unsigned vc, int unsigned count,
                               int unsigned limit, string what);
    int unsigned start = cycle;
    while (received[port][vc] < count && cycle < start + limit) tick();
    if (received[port][vc] < count) begin
      fail($sformatf(
           "%s: %0d of %0d flits on %s vc%0d after %0d cycles",
           what,
           received[port][vc],
           count,
           port_name(
               port
           ),
           vc,
           limit
           ));
    end
  endtask

  // Leave one output VC with exactly one credit, then offer two flits
  task automatic last_credit_trial(string name, int unsigned out_port, int unsigned vc,
                                   int unsigned first_in, int unsigned second_in,
                                   int unsigned first_length, int unsigned gap);
    int unsigned credits = advertised_out(out_port);
    int unsigned base;
    int unsigned expected;
    $display("router_last_credit: %s", name);
    hold_credit[out_port][vc] = 1'b1;
    hold_allowance[out_port][vc] = 0;
    base = received[out_port][vc];

    // Use all but one credit
    for (int unsigned index = 0; index + 1 < credits; index++) begin
      make_packet(first_in, vc, dst_next_stop(first_in, out_port), 1);
    end
    wait_received(out_port, vc, base + credits - 1, 100, name);

    // Offer two flits, the second one setup cycle after the first
    make_packet(first_in, vc, dst_next_stop(first_in, out_port), first_length);
    if (first_length == 1) begin
      repeat (gap) tick();
      make_packet(second_in, vc, dst_next_stop(second_in, out_port), 1);
    end
    expected = base + credits;
    repeat (30) tick();
    if (received[out_port][vc] != expected) begin
      fail($sformatf(
           "%s: %0d flits on %s vc%0d with %0d credits",
           name,
           received[out_port][vc] - base,
           port_name(
               out_port
           ),
           vc,
           credits
           ));
    end

    // Return one credit: exactly one more flit may follow
    hold_allowance[out_port][vc] = 1;
    wait_received(out_port, vc, expected + 1, 40, name);
    repeat (20) tick();
    if (received[out_port][vc] != expected + 1) begin
      fail($sformatf(
           "%s: %0d flits on %s vc%0d after one returned credit",
           name,
           received[out_port][vc] - base,
           port_name(
               out_port
           ),
           vc
           ));
    end
    hold_credit[out_port][vc] = 1'b0;
    drain(name);
    repeat (20) tick();
  endtask

  // Two heads for one output VC in consecutive cycles, with throttled credits
  task automatic interleave_trial(string name, int unsigned out_port, int unsigned vc,
                                  int unsigned first_in, int unsigned second_in, int unsigned gap,
                                  int unsigned delay);
    $display("router_last_credit: %s", name);
    release_delay_max[out_port] = delay;
    make_packet(first_in, vc, dst_toward(first_in, out_port), MAX_DATA_FLITS + 1);
    repeat (gap) tick();
    make_packet(second_in, vc, dst_toward(second_in, out_port), MAX_DATA_FLITS + 1);
    drain(name);
    release_delay_max[out_port] = 0;
    repeat (20) tick();
  endtask

  // Case: last credit and back-to-back heads (design review R1)
  task automatic run_router_last_credit();
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      last_credit_trial($sformatf("vc%0d two inputs in one setup cycle", vc), PORT_EAST, vc,
                        PORT_WEST, PORT_LOCAL, 1, 0);
      last_credit_trial($sformatf("vc%0d two inputs in consecutive setup cycles", vc), PORT_EAST,
                        vc, PORT_WEST, PORT_LOCAL, 1, 1);
      last_credit_trial($sformatf("vc%0d head and tail of one packet", vc), PORT_EAST, vc,
                        PORT_WEST, PORT_WEST, 2, 0);
      last_credit_trial($sformatf("vc%0d local output", vc), PORT_LOCAL, vc, PORT_SOUTH, PORT_WEST,
                        1, 1);
      last_credit_trial($sformatf("vc%0d north output", vc), PORT_NORTH, vc, PORT_SOUTH, PORT_LOCAL,
                        1, 1);
    end
    for (int unsigned gap = 0; gap < 3; gap++) begin
      for (int unsigned delay = 0; delay < 8; delay += 3) begin
        interleave_trial($sformatf("two heads gap %0d credit delay %0d", gap, delay), PORT_EAST,
                         VC_BULK_REQ, PORT_WEST, PORT_LOCAL, gap, delay);
        interleave_trial($sformatf("turn and straight heads gap %0d credit delay %0d", gap, delay),
                         PORT_NORTH, VC_LAT_RSP, PORT_WEST, PORT_SOUTH, gap, delay);
      end
    end

    // Three heads for one output VC at once
    $display("router_last_credit: three heads for north vc3");
    release_delay_max[PORT_NORTH] = 4;
    make_packet(PORT_WEST, VC_BULK_RSP, dst_toward(PORT_WEST, PORT_NORTH), MAX_DATA_FLITS + 1);
    make_packet(PORT_SOUTH, VC_BULK_RSP, dst_toward(PORT_SOUTH, PORT_NORTH), MAX_DATA_FLITS + 1);
    make_packet(PORT_LOCAL, VC_BULK_RSP, dst_toward(PORT_LOCAL, PORT_NORTH), MAX_DATA_FLITS + 1);
    make_packet(PORT_EAST, VC_BULK_RSP, dst_toward(PORT_EAST, PORT_NORTH), MAX_DATA_FLITS + 1);
    drain("three heads");
    final_checks();
  endtask

  // Two single flits to the local output in one cycle, and the input whose flit left first
  task automatic urgency_trial(int unsigned first_in, int unsigned first_vc, int unsigned first_urgency,
                               int unsigned second_in, int unsigned second_vc,
                               int unsigned second_urgency, output int unsigned winner);
    int unsigned first_serial = serial_count;
    int unsigned second_serial = serial_count + 1;

    // Write a flit from the node one cycle earlier, so both meet in their first setup cycle
    make_packet(first_in, first_vc, NODE_ID, 1, first_urgency);
    if (BYPASS && first_in == PORT_LOCAL) tick();
    make_packet(second_in, second_vc, NODE_ID, 1, second_urgency);
    drain("urgency trial");
    repeat (5) tick();
    winner = first_in;
    if (!leave_cycle.exists(first_serial) || !leave_cycle.exists(second_serial)) begin
      fail("urgency trial: a flit did not leave");
    end else if (outstanding.exists(first_serial) || outstanding.exists(second_serial)) begin
      fail("urgency trial: a flit is still in the router");
    end else begin
      if (leave_cycle[first_serial] == leave_cycle[second_serial]) begin
        fail("urgency trial: both flits left on the local output in one cycle");
      end
      if (leave_cycle[second_serial] < leave_cycle[first_serial]) winner = second_in;
    end
  endtask

  // Case: a head of higher urgency wins over an equal competitor that round robin would pick
  task automatic run_router_urgency();
    int unsigned pair_in[4][2] = '{
        '{PORT_WEST, PORT_SOUTH},
        '{PORT_NORTH, PORT_EAST},
        '{PORT_LOCAL, PORT_WEST},
        '{PORT_EAST, PORT_SOUTH}
    };
    int unsigned pair_vc[4][2] = '{
        '{VC_LAT_REQ, VC_LAT_RSP},
        '{VC_LAT_REQ, VC_LAT_RSP},
        '{VC_BULK_REQ, VC_BULK_RSP},
        '{VC_BULK_REQ, VC_BULK_RSP}
    };
    int unsigned levels[URGENCY_ROUNDS][2] = '{'{0, 3}, '{1, 2}, '{2, 3}};
    int unsigned first_winner;
    int unsigned second_winner;
    int unsigned winner;
    int unsigned loser;
    int unsigned low;
    int unsigned high;
    int unsigned overrides = 0;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = NEVER_AGED;
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = NEVER_AGED;
    for (int unsigned pair = 0; pair < 4; pair++) begin
      for (int unsigned round = 0; round < URGENCY_ROUNDS; round++) begin
        low  = levels[round][0];
        high = levels[round][1];

        // Two equal rounds: both flits are granted in each, so the pointer ends past the loser and
        // round robin, or the earlier injection time of a flit from the node, picks the same
        // winner again
        urgency_trial(pair_in[pair][0], pair_vc[pair][0], low, pair_in[pair][1], pair_vc[pair][1],
                      low, first_winner);
        urgency_trial(pair_in[pair][0], pair_vc[pair][0], low, pair_in[pair][1], pair_vc[pair][1],
                      low, second_winner);
        loser = pair_in[pair][0] + pair_in[pair][1] - second_winner;
        if (first_winner != second_winner) begin
          fail($sformatf("equal rounds of %s and %s went to different inputs", port_name(
                         pair_in[pair][0]), port_name(pair_in[pair][1])));
          continue;
        end

        // Give the other input the higher urgency, against the winner of the equal rounds
        if (loser == pair_in[pair][0]) begin
          urgency_trial(pair_in[pair][0], pair_vc[pair][0], high, pair_in[pair][1],
                        pair_vc[pair][1], low, winner);
        end else begin
          urgency_trial(pair_in[pair][0], pair_vc[pair][0], low, pair_in[pair][1],
                        pair_vc[pair][1], high, winner);
        end
        $display("router_urgency: %s urgency %0d against the round-robin pick %s urgency %0d, %s first",
                 port_name(loser), high, port_name(second_winner), low, port_name(winner));
        if (winner != loser) begin
          fail($sformatf("%s with urgency %0d lost to %s with urgency %0d", port_name(loser), high,
                         port_name(winner), low));
        end else begin
          overrides++;
        end
      end
    end
    $display("router_urgency: higher urgency beat the round-robin pick in %0d of %0d rounds",
             overrides, 4 * URGENCY_ROUNDS);
    if (overrides == 0) fail("no round where urgency overrode round robin");
    final_checks();
  endtask

  // Queue one single-flit packet sent from a router farther upstream, or only announced
  function automatic int unsigned script_flit(int unsigned in_port, int unsigned vc,
                                              int unsigned dst, int unsigned distance, bit drop);
    scripted_t script;
    make_packet(in_port, vc, dst, 1, $urandom_range(3, 0));
    script.port = in_port;
    script.distance = distance;
    script.drop = drop;
    script.record = pending_q[in_port][vc].pop_back();
    script_q.push_back(script);
    return script.record.serial;
  endfunction

  function automatic void expect_delay(int unsigned serial, int unsigned expected, string what);
    if (!leave_delay.exists(serial)) begin
      fail($sformatf("%s: flit %0d did not leave", what, serial));
    end else if (leave_delay[serial] != expected) begin
      fail($sformatf("%s: flit %0d left %0d cycles after its write, expected %0d", what, serial,
                     leave_delay[serial], expected));
    end
  endfunction

  // Case: on an idle router a landing flit leaves two cycles after its write and a flit from the
  // node two cycles, or three when allocation runs ahead. A flit announced from two hops
  // upstream that never arrives must leave no request, flit or credit behind, and a real flit on
  // the same VC right after it must keep its two cycles.
  task automatic run_router_landing();
    int unsigned serial;
    int unsigned dst;
    int unsigned base_requests;
    int unsigned base_delivered;
    int unsigned phantoms = 0;
    int unsigned local_delay = BYPASS ? 3 : 2;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        serial = script_flit(port, vc, legal_dst(port), 1, 1'b0);
        drain("idle timing");
        repeat (4) tick();
        expect_delay(serial, (port == PORT_LOCAL) ? local_delay : 2,
                     $sformatf("single flit from %s vc%0d", port_name(port), vc));
      end
    end
    $display("router_landing: single flits leave 2 cycles after their write, %0d from the node",
             local_delay);
    if (BYPASS) begin
      for (int unsigned port = 0; port < NUM_DIRS; port++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          for (int unsigned gap = 0; gap < 3; gap++) begin
            base_requests = requests_seen;
            base_delivered = delivered_count;
            dst = legal_dst(port);
            void'(script_flit(port, vc, dst, 2, 1'b1));
            phantoms++;
            if (gap == 2) begin
              repeat (12) tick();
              if (requests_seen != base_requests || delivered_count != base_delivered) begin
                fail($sformatf("flit announced on %s vc%0d that never came: %0d requests and %0d flits followed",
                               port_name(port), vc, requests_seen - base_requests,
                               delivered_count - base_delivered));
              end
              continue;
            end
            repeat (gap) tick();
            serial = script_flit(port, vc, legal_dst(port), 1 + gap % 2, 1'b0);
            drain("flit after a missing one");
            repeat (4) tick();
            expect_delay(serial, 2, $sformatf("flit on %s vc%0d %0d cycles after a missing one",
                                              port_name(port), vc, gap + 1));
            if (delivered_count != base_delivered + 1) begin
              fail($sformatf("%0d flits left after a missing flit and one real flit on %s vc%0d",
                             delivered_count - base_delivered, port_name(port), vc));
            end
          end
        end
      end
      $display("router_landing: %0d flits announced from two hops upstream never came", phantoms);
    end
    final_checks();
  endtask

  // Case: every input VC that can reach the north output keeps it busy with low aging thresholds,
  // so flits age and the rotation pick decides. No flit may lose more eligible cycles in a row
  // than the head-of-line bound allows.
  task automatic run_router_head_bound();
    int unsigned inputs[4] = '{PORT_SOUTH, PORT_EAST, PORT_WEST, PORT_LOCAL};
    int unsigned start = cycle;
    int unsigned phase_end = 0;
    int unsigned aged_requests = 0;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(1);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(2);
    while (cycle < start + 4000) begin
      if (cycle >= phase_end) begin
        phase_end = cycle + 500;
        release_delay_max[PORT_NORTH] = $urandom_range(1, 0) ? 0 : 3;
      end
      foreach (inputs[index]) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (pending_q[inputs[index]][vc].size() < 2) begin
            make_packet(inputs[index], vc, dst_toward(inputs[index], PORT_NORTH),
                        $urandom_range(MAX_DATA_FLITS + 1, 1), $urandom_range(3, 0));
          end
        end
      end
      tick();
      if (BYPASS && rtr_link_ssr[PORT_NORTH].valid === 1'b1 && rtr_link_ssr[PORT_NORTH].aged) begin
        aged_requests++;
      end
    end
    final_checks();
    $display("router_head_bound: longest run of lost eligible cycles %0d (bound %0d latency, %0d bulk), %0d aged requests on north",
             longest_loss, loss_bound(CLASS_LATENCY), loss_bound(CLASS_BULK), aged_requests);
    if (longest_loss == 0) fail("no flit lost an eligible cycle");
    if (BYPASS && aged_requests == 0) fail("no aged request on the north output");
  endtask

  // Queue one packet on the router-like upstream of an input, and return the serial of its head
  function automatic int unsigned stream_packet(int unsigned in_port, int unsigned vc,
                                                int unsigned dst, int unsigned length,
                                                int unsigned urgency);
    int unsigned first = serial_count;
    make_packet(in_port, vc, dst, length, urgency);
    while (pending_q[in_port][vc].size() != 0) begin
      stream_q[in_port][vc].push_back(pending_q[in_port][vc].pop_front());
    end
    return first;
  endfunction

  function automatic int unsigned stream_total();
    int unsigned total = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        total += stream_q[port][channel].size();
      end
    end
    return total;
  endfunction

  // Send at most one stream flit per input in this cycle. Like a router, the upstream counts a
  // credit in the cycle it returns and sends the setup request in that cycle, so the flit is on
  // the link in the next cycle. The default upstream sends it one cycle later.
  function automatic void stream_cycle();
    flit_rec_t record;
    stream_ssr = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (stream_q[port][channel].size() == 0) continue;
        if (up_credit[port][channel] + int'(rtr_link_credit[port][channel] === 1'b1) == 0) continue;
        record = stream_q[port][channel].pop_front();
        record.inject_cycle = cycle + 1;
        staged[port].valid = 1'b1;
        staged[port].flit = record.flit;
        if (BYPASS && port < NUM_DIRS) stream_ssr[port][0] = upstream_request(record, 1);
        outstanding[record.serial] = record;
        if (order_q[port][channel].size() == 0) front_since[port][channel] = cycle + 1;
        order_q[port][channel].push_back(record.serial);

        // The credit returning now is counted at the coming edge, so the count can wrap below
        // zero until then
        up_credit[port][channel]--;
        break;
      end
    end
  endfunction

  // Run the directed streams until every flit has left the router
  task automatic stream_drain(string phase);
    int unsigned start = cycle;
    while ((stream_total() != 0 || outstanding.size() != 0) && cycle < start + DRAIN_LIMIT) begin
      stream_cycle();
      tick();
    end
    stream_ssr = '0;
    if (stream_total() != 0 || outstanding.size() != 0) begin
      fail($sformatf("%s: %0d stream flits queued and %0d in the router after %0d cycles", phase,
                     stream_total(), outstanding.size(), DRAIN_LIMIT));
    end
  endtask

  // Output of a stream from one input, a different one for each VC where XY routing allows
  function automatic int unsigned stream_output(int unsigned in_port, int unsigned vc);
    case (in_port)
      PORT_NORTH: return (vc % 2 == 0) ? PORT_SOUTH : PORT_LOCAL;
      PORT_SOUTH: return (vc % 2 == 0) ? PORT_NORTH : PORT_LOCAL;
      PORT_WEST: begin
        int unsigned outputs[NUM_VCS] = '{PORT_EAST, PORT_NORTH, PORT_SOUTH, PORT_LOCAL};
        return outputs[vc];
      end
      PORT_EAST: begin
        int unsigned outputs[NUM_VCS] = '{PORT_WEST, PORT_SOUTH, PORT_NORTH, PORT_LOCAL};
        return outputs[vc];
      end
      default: return vc;
    endcase
  endfunction

  // Queue packets of random length on one input VC until the stream holds a number of flits
  function automatic int unsigned queue_stream(int unsigned in_port, int unsigned vc,
                                               int unsigned out_port, int unsigned flits,
                                               int unsigned urgency);
    int unsigned first = serial_count;
    int unsigned length;
    while (serial_count - first < flits) begin
      length = $urandom_range(MAX_DATA_FLITS + 1, 1);
      if (length > flits - (serial_count - first)) length = flits - (serial_count - first);
      void'(stream_packet(in_port, vc, dst_next_stop(in_port, out_port), length, urgency));
    end
    return first;
  endfunction

  // Case: a stream on one input VC of an idle router leaves at one flit per cycle on three
  // credits (four at hop limit 1), with the upstream spending each credit as it returns
  task automatic run_router_stream();
    localparam int unsigned STREAM_FLITS = 32;
    int unsigned first;
    int unsigned out_port;
    int unsigned gap;
    int unsigned slow_gaps;
    int unsigned streams = 0;
    string gaps;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        out_port = stream_output(port, vc);
        first = queue_stream(port, vc, out_port, STREAM_FLITS, $urandom_range(3, 0));
        stream_drain($sformatf("stream from %s vc%0d", port_name(port), vc));
        repeat (10) tick();

        // Compare the leave cycles of consecutive flits
        slow_gaps = 0;
        gaps = "";
        for (int unsigned serial = first + 1; serial < first + STREAM_FLITS; serial++) begin
          if (!leave_cycle.exists(serial) || !leave_cycle.exists(serial - 1)) begin
            fail($sformatf("stream from %s vc%0d: flit %0d or the one before did not leave",
                           port_name(port), vc, serial));
            break;
          end
          gap = leave_cycle[serial] - leave_cycle[serial-1];
          if (serial - first <= 12) gaps = {gaps, $sformatf(" %0d", gap)};
          if (gap != 1) slow_gaps++;
        end
        $display("router_stream: %s vc%0d to %s, %0d flits in %0d cycles, gaps%s ...",
                 port_name(port), vc, port_name(out_port), STREAM_FLITS,
                 leave_cycle[first+STREAM_FLITS-1] - leave_cycle[first] + 1, gaps);
        if (slow_gaps != 0) begin
          fail($sformatf("stream from %s vc%0d to %s: %0d of %0d gaps above one cycle",
                         port_name(port), vc, port_name(out_port), slow_gaps, STREAM_FLITS - 1));
        end
        streams++;
      end
    end
    $display("router_stream: %0d streams checked", streams);
    final_checks();
  endtask

  // Run one head held losing by a stream of a higher rank on its output, and check the lost
  // cycles at its grant. Aged after T + 1 losses, the head wins the next allocation, which runs
  // one cycle ahead of its setup cycle when the hop limit is above one.
  task automatic aged_head_trial(int unsigned head_vc, int unsigned stream_vc);
    localparam int unsigned LEAD_FLITS = 6;
    int unsigned threshold = regs_rtr_cfg.aging_threshold[head_vc/2];
    int unsigned expected = threshold + 1 + (BYPASS ? 1 : 0);
    int unsigned base = received[PORT_EAST][stream_vc];
    int unsigned start = cycle;
    int unsigned head;
    void'(queue_stream(PORT_LOCAL, stream_vc, PORT_EAST, 3 * threshold + 24, 3));

    // Let the stream reach its full rate before the head arrives
    while (received[PORT_EAST][stream_vc] < base + LEAD_FLITS && cycle < start + 100) begin
      stream_cycle();
      tick();
    end
    head = stream_packet(PORT_WEST, head_vc, dst_next_stop(PORT_WEST, PORT_EAST), 1, 0);
    stream_drain("aged head");
    repeat (10) tick();

    if (!wait_at_grant.exists(head)) begin
      fail($sformatf("aged head on west vc%0d was not granted", head_vc));
      return;
    end
    $display("%s: west vc%0d head lost %0d cycles to local vc%0d (threshold %0d, expected %0d), aged request %0b",
             case_name, head_vc, wait_at_grant[head], stream_vc, threshold, expected,
             aged_request.exists(head));
    if (wait_at_grant[head] != expected) begin
      fail($sformatf("west vc%0d head granted after %0d lost cycles, expected %0d", head_vc,
                     wait_at_grant[head], expected));
    end
    if (BYPASS && !aged_request.exists(head)) begin
      fail($sformatf("west vc%0d head was granted without the aged bit in its request", head_vc));
    end
  endtask

  // Case: streams alone on an idle router lose far fewer cycles than the aging thresholds, so no
  // setup request is aged. A head held losing to a stream of a higher rank is aged and granted
  // after the stated number of lost cycles.
  task automatic run_router_aged_clear();
    localparam int unsigned STREAM_FLITS = 24;
    int unsigned aged_before;
    int unsigned longest_wait = 0;
    int unsigned first;
    check_aged = 1'b1;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(4);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(8);

    // Run every input VC alone, from the router-like and from the default upstream
    aged_before = aged_request.num();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        first = queue_stream(port, vc, stream_output(port, vc), STREAM_FLITS, $urandom_range(3, 0));
        stream_drain($sformatf("stream from %s vc%0d", port_name(port), vc));
        for (int unsigned length = 0; length < STREAM_FLITS; length += MAX_DATA_FLITS + 1) begin
          make_packet(port, vc, dst_toward(port, stream_output(port, vc)), MAX_DATA_FLITS + 1,
                      $urandom_range(3, 0));
        end
        drain($sformatf("packets from %s vc%0d", port_name(port), vc));
        repeat (10) tick();
        for (int unsigned serial = first; serial < serial_count; serial++) begin
          if (wait_at_grant.exists(serial) && wait_at_grant[serial] > longest_wait) begin
            longest_wait = wait_at_grant[serial];
          end
        end
      end
    end
    if (BYPASS) begin
      $display("router_aged_clear: streams alone lost at most %0d cycles per flit, %0d aged requests",
               longest_wait, aged_request.num() - aged_before);
      if (aged_request.num() != aged_before) begin
        fail($sformatf("%0d aged setup requests from streams alone (thresholds 4 and 8)",
                       aged_request.num() - aged_before));
      end
    end else begin
      $display("router_aged_clear: streams alone lost at most %0d cycles per flit, no setup requests at hop limit 1",
               longest_wait);
    end

    // Hold a bulk head behind the latency class, and a latency head behind higher urgency
    aged_head_trial(VC_BULK_REQ, VC_LAT_REQ);
    aged_head_trial(VC_LAT_RSP, VC_LAT_REQ);
    final_checks();
  endtask

  // Send the next flit of a stream from the west neighbour, and return whether one was sent.
  // With bypass the request comes from the given distance and plans its stop at the router after
  // this one, so the flit passes here on the landing token of this router and a credit of the
  // east output. One idle cycle follows every tail of a longer packet, because a head requested
  // in the cycle after that tail finds the output VC still held and is cut short. With a hop
  // limit of one the flits stop here on credits, back to back. With on_return set and bypass, a
  // flit is sent only in a cycle in which an east credit of the VC returns to the router.
  function automatic bit pass_stream_cycle(int unsigned vc, int unsigned distance = 1,
                                           bit on_return = 1'b0);
    flit_rec_t record;
    stream_ssr = '0;
    if (pass_idle != 0) begin
      pass_idle--;
      return 1'b0;
    end
    if (stream_q[PORT_WEST][vc].size() == 0) return 1'b0;
    if (on_return && BYPASS && link_rtr_credit[PORT_EAST][vc] !== 1'b1) return 1'b0;
    if (BYPASS && up_token[PORT_WEST][vc] + int'(rtr_link_token[PORT_WEST][vc] === 1'b1) <= 0) begin
      return 1'b0;
    end
    if (!BYPASS && up_credit[PORT_WEST][vc] + int'(rtr_link_credit[PORT_WEST][vc] === 1'b1) == 0)
    begin
      return 1'b0;
    end
    record = stream_q[PORT_WEST][vc].pop_front();
    record.inject_cycle = cycle + 1;
    record.passing = BYPASS;
    staged[PORT_WEST].valid = 1'b1;
    staged[PORT_WEST].flit = record.flit;
    if (BYPASS) begin
      stream_ssr[PORT_WEST][distance-1] = upstream_request(record, distance + 1);
      up_token[PORT_WEST][vc]--;
    end else begin
      up_credit[PORT_WEST][vc]--;
    end
    outstanding[record.serial] = record;
    if (order_q[PORT_WEST][vc].size() == 0) front_since[PORT_WEST][vc] = cycle + 1;
    order_q[PORT_WEST][vc].push_back(record.serial);
    if (record.flit.tail && !record.flit.head && BYPASS) pass_idle = 1;
    return 1'b1;
  endfunction

  // Distances of the passing streams: every one from which a request can pass this router
  function automatic int unsigned stream_distances();
    return BYPASS ? ((HOP_LIMIT - 1 < 3) ? HOP_LIMIT - 1 : 3) : 1;
  endfunction

  // Start watching the claims of a head
  function automatic void watch_claims(int unsigned serial, int unsigned vc, int unsigned distance,
                                       int unsigned trace_lines);
    claim_serial = int'(serial);
    claim_port = PORT_LOCAL;
    claim_vc = vc;
    claim_out = PORT_EAST;
    claim_distance = distance;
    claims_total = 0;
    claims_aged = 0;
    claim_pending = 1'b0;
    stream_cuts = 0;
    claim_trace_lines = trace_lines;
  endfunction

  // Check the watched head after its trial, and return whether it was aged
  function automatic bit check_claims(string trial, int unsigned head);
    int unsigned threshold = regs_rtr_cfg.aging_threshold[claim_vc/2];
    stream_ssr = '0;
    claim_serial = -1;
    claim_trace_lines = 0;
    if (!wait_at_grant.exists(head)) begin
      fail($sformatf("%s: local vc%0d head was not granted", trial, claim_vc));
      return 1'b0;
    end
    $display("%s: %s: local vc%0d head left %0d cycles after its write, lost %0d eligible cycles (threshold %0d) and %0d claims, %0d of them aged (limit %0d), %0d stream flits cut short",
             case_name, trial, claim_vc, leave_delay[head], wait_at_grant[head], threshold,
             claims_total, claims_aged, NUM_PORTS - 1, stream_cuts);
    if (claims_aged > NUM_PORTS - 1) begin
      fail($sformatf("%s: local vc%0d head lost %0d claims of its output VC after aging, limit %0d",
                     trial, claim_vc, claims_aged, NUM_PORTS - 1));
    end
    return wait_at_grant[head] > threshold;
  endfunction

  // Run a head from the node toward the east output VC while two-flit packets from the west
  // neighbour take that VC, and count the claims it loses once aged
  task automatic claim_stream_trial(int unsigned vc, int unsigned distance);
    localparam int unsigned STREAM_PACKETS = 40;
    localparam int unsigned LEAD_FLITS = 6;
    localparam int unsigned TRIAL_LIMIT = 2000;
    int unsigned threshold = regs_rtr_cfg.aging_threshold[vc/2];
    int unsigned base = received[PORT_EAST][vc];
    int unsigned start = cycle;
    int unsigned head;
    string trial = $sformatf("two-flit stream from distance %0d", distance);

    // Queue the stream and let it reach its rate before the head arrives
    for (int unsigned packet = 0; packet < STREAM_PACKETS; packet++) begin
      void'(stream_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_EAST), 2, 3));
    end
    pass_idle = 0;
    while (received[PORT_EAST][vc] < base + LEAD_FLITS && cycle < start + 100) begin
      void'(pass_stream_cycle(vc, distance));
      tick();
    end

    // Watch a single-flit head of the lowest urgency on the same output VC
    head = serial_count;
    make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_EAST), 1, 0);
    watch_claims(head, vc, distance, (distance == 1) ? threshold + 8 : 0);
    while ((stream_total() != 0 || outstanding.size() != 0 || pending_total() != 0) &&
           cycle < start + TRIAL_LIMIT) begin
      void'(pass_stream_cycle(vc, distance));
      tick();
    end
    stream_ssr = '0;
    repeat (10) tick();
    if (!check_claims(trial, head)) begin
      fail($sformatf("%s: local vc%0d head was never aged, so the claim limit was not exercised",
                     trial, vc));
    end
  endtask

  // Case: a head from the node ages while two-flit packets pass the router from upstream on its
  // output VC, each head one idle cycle after the previous tail, from every distance that can pass
  task automatic run_router_claim_stream();
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(2);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(3);
    for (int unsigned distance = 1; distance <= stream_distances(); distance++) begin
      claim_stream_trial(VC_LAT_REQ, distance);
      claim_stream_trial(VC_BULK_RSP, distance);
    end
    final_checks();
  endtask

  // Run a head from the node toward the east output VC while packets from the west neighbour
  // stream past on that VC. The east credits of the VC come back one at a time every period
  // cycles, and a stream flit is requested exactly in the cycles in which one comes back, so it
  // takes the last credit whenever the head does not. The phase shifts those cycles against the
  // head's own setup cycles. Returns whether the head was aged.
  task automatic credit_return_trial(string trial, int unsigned vc, int unsigned distance,
                                     int unsigned flits, int unsigned packets,
                                     int unsigned period, int unsigned phase,
                                     int unsigned limit, output bit aged);
    int unsigned base = received[PORT_EAST][vc];
    int unsigned start = cycle;
    int unsigned sent = 0;
    int unsigned head;

    // Queue the stream and let its first flits take every east credit of the VC
    hold_credit[PORT_EAST][vc] = 1'b1;
    hold_allowance[PORT_EAST][vc] = 0;
    for (int unsigned packet = 0; packet < packets; packet++) begin
      void'(stream_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_EAST), flits, 3));
    end
    pass_idle = 0;
    while (sent < advertised_out(PORT_EAST) && cycle < start + 100) begin
      if (pass_stream_cycle(vc, distance)) sent++;
      tick();
    end
    stream_ssr = '0;
    while (received[PORT_EAST][vc] < base + advertised_out(PORT_EAST) && cycle < start + 100) begin
      tick();
    end

    // Return one credit every period cycles while a single-flit head of the lowest urgency waits.
    // The head is written in a cycle aligned to the returns, so the phases differ.
    while (cycle % period != 0) tick();
    head = serial_count;
    make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_EAST), 1, 0);
    watch_claims(head, vc, distance, 0);
    while (!wait_at_grant.exists(head) && cycle < start + limit) begin
      if ((cycle + phase) % period == 0) hold_allowance[PORT_EAST][vc] = 1;
      void'(pass_stream_cycle(vc, distance, 1'b1));
      tick();
    end

    // Let the rest of the stream through
    hold_credit[PORT_EAST][vc] = 1'b0;
    while ((stream_total() != 0 || outstanding.size() != 0) && cycle < start + limit + 500)
    begin
      void'(pass_stream_cycle(vc, distance));
      tick();
    end
    stream_ssr = '0;
    repeat (10) tick();
    aged = check_claims(trial, head);
  endtask

  // Case: a head from the node waits for the last east credit of its VC while single-flit packets
  // from upstream pass the router on that VC and take each credit that it is not granted, from
  // every distance that can pass. With a hop limit of one the packets wait at the west input and
  // outrank the head by urgency instead. In at least one phase per VC the head must age.
  task automatic run_router_single_flit_pass();
    localparam int unsigned STREAM_FLITS = 1;
    localparam int unsigned STREAM_PACKETS = 40;
    localparam int unsigned RETURN_PERIOD = 4;
    localparam int unsigned TRIAL_LIMIT = 1000;
    int unsigned vcs[2] = '{VC_LAT_REQ, VC_BULK_RSP};
    string trial;
    bit aged;
    bit aged_any;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(2);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(3);
    for (int unsigned distance = 1; distance <= stream_distances(); distance++) begin
      foreach (vcs[index]) begin
        int unsigned vc = vcs[index];
        aged_any = 1'b0;
        for (int unsigned phase = 0; phase < 2; phase++) begin
          trial = $sformatf("single-flit stream from distance %0d, phase %0d", distance, phase);
          credit_return_trial(trial, vc, distance, STREAM_FLITS, STREAM_PACKETS, RETURN_PERIOD,
                              phase, TRIAL_LIMIT, aged);
          aged_any |= aged;
        end
        if (!aged_any) begin
          fail($sformatf("local vc%0d head was never aged at distance %0d, so the claim limit was not exercised",
                         vc, distance));
        end
      end
    end
    final_checks();
  endtask

  // Case: reset in mid-traffic while a granted flit leaves the router, then traffic from the
  // first cycle after reset
  task automatic run_router_reset();
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned ATTEMPTS = 200;
    int unsigned attempts;
    bit moving;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      random_traffic(packet_count + 400, 300 + $urandom_range(200, 0));

      // Assert reset inside a traversal cycle, before the edge that would close it
      attempts = 0;
      do begin
        #($urandom_range(4, 1));
        moving = flits_leaving() != 0;
        if (!moving) tick();
        attempts++;
      end while (!moving && attempts < ATTEMPTS);
      if (!moving) fail($sformatf("reset %0d: no flit left the router in %0d cycles", round, ATTEMPTS));
      $display("router_reset: reset %0d with %0d flits in the router, %0d of them leaving", round,
               outstanding.size(), flits_leaving());
      reset_router(1'b1);
    end
    random_traffic(packet_count + 400, 2000);
    final_checks();
    if (delivered_count == 0) fail("no flit left the router after the last reset");
  endtask

  // Queue a single-flit packet whose head carries the given injection time
  function automatic int unsigned timed_packet(int unsigned in_port, int unsigned vc,
                                               int unsigned dst, int unsigned stamp);
    flit_rec_t record;
    head_t head;
    int unsigned serial = serial_count;
    make_packet(in_port, vc, dst, 1);
    record = pending_q[in_port][vc].pop_back();
    head = payload_to_head(record.flit.payload);
    head.inject_time = TIME_W'(stamp);
    record.flit.payload[HEAD_USED_W-1:0] = head;
    pending_q[in_port][vc].push_back(record);
    return serial;
  endfunction

  // Case: three bulk heads of equal urgency wait on three inputs for the north output, with
  // injection times 0, 21,846 and 43,691. Compared modulo 2^16 each is earlier than the next and
  // the last is earlier than the first. The north credits then come back one per cycle, and the
  // output must grant one head per credit long before any of them can age.
  task automatic run_router_time_wrap();
    localparam int unsigned HEADS = 3;
    localparam int unsigned BULK_THRESHOLD = 40;
    localparam int unsigned FIRST_LIMIT = 6;
    localparam int unsigned NEXT_LIMIT = 3;
    int unsigned times[HEADS] = '{0, 21846, 43691};
    int unsigned groups[2][HEADS] = '{
        '{PORT_SOUTH, PORT_WEST, PORT_EAST},
        '{PORT_WEST, PORT_EAST, PORT_LOCAL}
    };
    int unsigned bulk_vcs[2] = '{VC_BULK_REQ, VC_BULK_RSP};
    int unsigned serials[HEADS];
    int unsigned order[$];
    int unsigned credits = advertised_out(PORT_NORTH);
    int unsigned base;
    int unsigned release_cycle;
    int unsigned previous;
    int unsigned in_port;
    int unsigned vc;
    string trial;
    check_aged = 1'b1;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(4);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(BULK_THRESHOLD);
    foreach (bulk_vcs[vc_index]) begin
      vc = bulk_vcs[vc_index];
      foreach (groups[group]) begin
        for (int unsigned rotation = 0; rotation < HEADS; rotation++) begin
          trial = $sformatf("vc%0d, inputs %s %s %s, rotation %0d", vc,
                            port_name(groups[group][0]), port_name(groups[group][1]),
                            port_name(groups[group][2]), rotation);

          // Take every north credit of the VC and hold the returns
          hold_credit[PORT_NORTH][vc] = 1'b1;
          hold_allowance[PORT_NORTH][vc] = 0;
          base = received[PORT_NORTH][vc];
          for (int unsigned index = 0; index < credits; index++) begin
            make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_NORTH), 1);
          end
          wait_received(PORT_NORTH, vc, base + credits, 100, trial);

          // Write the three heads and let them wait for a credit
          for (int unsigned index = 0; index < HEADS; index++) begin
            in_port = groups[group][index];
            serials[index] = timed_packet(in_port, vc, dst_next_stop(in_port, PORT_NORTH),
                                          times[(index + rotation) % HEADS]);
          end
          repeat (12) tick();
          if (received[PORT_NORTH][vc] != base + credits) begin
            fail($sformatf("%s: a head left with no credit", trial));
          end

          // Return the three credits, one per cycle
          hold_allowance[PORT_NORTH][vc] = HEADS;
          release_cycle = cycle;
          wait_received(PORT_NORTH, vc, base + credits + HEADS, 4 * BULK_THRESHOLD, trial);
          order.delete();
          foreach (serials[index]) begin
            if (leave_cycle.exists(serials[index])) order.push_back(leave_cycle[serials[index]]);
          end
          order.sort();
          previous = release_cycle + FIRST_LIMIT - NEXT_LIMIT;
          foreach (order[index]) begin
            if (order[index] > previous + NEXT_LIMIT) begin
              fail($sformatf("%s: head %0d of %0d left %0d cycles after the credits were released",
                             trial, index + 1, HEADS, order[index] - release_cycle));
            end
            previous = order[index];
          end
          foreach (serials[index]) begin
            if (aged_request.exists(serials[index]) ||
                (wait_at_grant.exists(serials[index]) &&
                 wait_at_grant[serials[index]] > BULK_THRESHOLD)) begin
              fail($sformatf("%s: head %0d was granted only after aging", trial, serials[index]));
            end
          end
          $display("router_time_wrap: %s: heads left %0d, %0d and %0d cycles after the release",
                   trial, order.size() > 0 ? order[0] - release_cycle : -1,
                   order.size() > 1 ? order[1] - release_cycle : -1,
                   order.size() > 2 ? order[2] - release_cycle : -1);
          hold_credit[PORT_NORTH][vc] = 1'b0;
          drain(trial);
          repeat (10) tick();
        end
      end
    end
    final_checks();
  endtask

  // Case: a bulk head held losing to a latency stream for longer than its wait counter can count,
  // at the largest bulk threshold. It is aged and granted after exactly T(c) + 2 lost cycles
  // (T(c) + 1 at hop limit 1), as with a small threshold.
  task automatic run_router_aged_saturate();
    localparam int unsigned LARGEST_THRESHOLD = 2 ** AGING_W - 1;
    check_aged = 1'b1;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(4);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(LARGEST_THRESHOLD);
    starve_limit = STARVE_LIMIT + LARGEST_THRESHOLD;
    for (int unsigned vc = NUM_VCS / 2; vc < NUM_VCS; vc++) begin
      aged_head_trial(vc, vc - NUM_VCS / 2);
    end
    final_checks();
  endtask

  // Queue one packet whose head carries the given urgency and injection time
  function automatic int unsigned stamped_packet(int unsigned in_port, int unsigned vc,
                                                 int unsigned dst, int unsigned length,
                                                 int unsigned urgency, int stamp);
    flit_rec_t record;
    head_t head;
    int unsigned first = serial_count;
    int unsigned position;
    make_packet(in_port, vc, dst, length, urgency);
    position = pending_q[in_port][vc].size() - length;
    record = pending_q[in_port][vc][position];
    head = payload_to_head(record.flit.payload);
    head.inject_time = TIME_W'(stamp);
    record.flit.payload[HEAD_USED_W-1:0] = head;
    pending_q[in_port][vc][position] = record;
    return first;
  endfunction

  // Queue one single-flit packet from a router farther upstream, with its urgency and time
  function automatic int unsigned script_stamped(int unsigned in_port, int unsigned vc,
                                                 int unsigned dst, int unsigned distance,
                                                 int unsigned urgency, int stamp);
    scripted_t script;
    int unsigned serial = stamped_packet(in_port, vc, dst, 1, urgency, stamp);
    script.port = in_port;
    script.distance = distance;
    script.drop = 1'b0;
    script.record = pending_q[in_port][vc].pop_back();
    script_q.push_back(script);
    return serial;
  endfunction

  // Wait until one flit has left the router
  task automatic wait_left(int unsigned serial, int unsigned limit, string what);
    int unsigned start = cycle;
    while (!leave_cycle.exists(serial) && cycle < start + limit) tick();
    if (!leave_cycle.exists(serial)) begin
      fail($sformatf("%s: flit %0d did not leave within %0d cycles", what, serial, limit));
    end
  endtask

  // Cycle in which a flit was written, from the flit after it has left
  function automatic int unsigned write_cycle(int unsigned serial);
    return leave_cycle[serial] - leave_delay[serial];
  endfunction

  // Fail unless both flits left and the first left before the second
  function automatic bit check_left_before(int unsigned first, int unsigned second, string what);
    if (!leave_cycle.exists(first) || !leave_cycle.exists(second)) begin
      fail($sformatf("%s: flit %0d or %0d did not leave", what, first, second));
      return 1'b0;
    end
    if (leave_cycle[first] >= leave_cycle[second]) begin
      fail($sformatf("%s: flit %0d left in cycle %0d, not before flit %0d in cycle %0d", what,
                     first, leave_cycle[first], second, leave_cycle[second]));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Take every east or north credit of one VC with single flits from the node and hold the returns
  task automatic exhaust_credits(int unsigned out_port, int unsigned vc, string what);
    int unsigned credits = advertised_out(out_port);
    int unsigned base = received[out_port][vc];
    hold_credit[out_port][vc] = 1'b1;
    hold_allowance[out_port][vc] = 0;
    for (int unsigned index = 0; index < credits; index++) begin
      make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, out_port), 1);
    end
    wait_received(out_port, vc, base + credits, 100, what);
  endtask

  // A head from the node waits for the east VC of a two-flit packet from the west, whose tail
  // comes late. The tail's grant releases the VC in the cycle the head becomes the candidate, so
  // the head must be granted in the next setup cycle and leave one cycle after the tail.
  task automatic owner_release_trial(int unsigned vc, inout int unsigned seen);
    string trial = $sformatf("vc%0d tail granted", vc);
    int unsigned holder = serial_count;
    int unsigned waiting;
    flit_rec_t tail;

    // Send the packet's head and keep its tail back
    make_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_EAST), 2);
    tail = pending_q[PORT_WEST][vc].pop_back();
    wait_left(holder, 20, trial);

    // Queue the waiting head, then the tail
    waiting = serial_count;
    make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_EAST), 1);
    repeat (8) tick();
    pending_q[PORT_WEST][vc].push_back(tail);
    drain(trial);
    repeat (4) tick();
    if (!check_left_before(tail.serial, waiting, trial)) return;
    $display("router_owner_same_cycle: %s: waiting head left %0d cycle(s) after the tail", trial,
             leave_cycle[waiting] - leave_cycle[tail.serial]);
    if (leave_cycle[waiting] != leave_cycle[tail.serial] + 1) begin
      fail($sformatf("%s: head not granted in the setup cycle after the tail's grant", trial));
    end else begin
      seen++;
    end
  endtask

  // The tail of a packet from the west has no east credit and only a return due, which the
  // testbench holds back, so the tail is not granted. A head from the node that allocation took as
  // the next candidate gets a credit in its setup cycle but must not claim the VC that the packet
  // still holds.
  task automatic owner_held_trial(int unsigned vc, inout int unsigned seen);
    string trial = $sformatf("vc%0d tail not granted", vc);
    int unsigned credits = advertised_out(PORT_EAST);
    int unsigned base = received[PORT_EAST][vc];
    int unsigned holder = serial_count;
    int unsigned tail = holder + credits;
    int unsigned waiting;
    int unsigned start = cycle;
    hold_credit[PORT_EAST][vc] = 1'b1;
    hold_allowance[PORT_EAST][vc] = 0;

    // Write the packet and the head in one cycle, the head one cycle later at hop limit one
    make_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_EAST), credits + 1);
    if (!BYPASS) tick();
    waiting = serial_count;
    make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_EAST), 1);

    // In the tail's first setup cycle return one credit for the cycle after
    while (received[PORT_EAST][vc] < base + credits - 1 && cycle < start + 40) tick();
    hold_allowance[PORT_EAST][vc] = 1;
    repeat (12) tick();
    hold_credit[PORT_EAST][vc] = 1'b0;
    drain(trial);
    repeat (4) tick();
    if (!check_left_before(tail, waiting, trial)) return;
    $display("router_owner_same_cycle: %s: tail left %0d cycles after the flit before it, waiting head %0d after the tail",
             trial, leave_cycle[tail] - leave_cycle[tail-1], leave_cycle[waiting] - leave_cycle[tail]);
    if (leave_cycle[tail] > leave_cycle[tail-1] + 1) seen++;
  endtask

  // A head from the node is offered for a free east VC while a two-flit packet from upstream
  // passes the router and claims that VC in the same cycle. The head must not be sent until the
  // passing tail has gone.
  task automatic owner_claim_pass_trial(int unsigned vc, int unsigned distance,
                                        inout int unsigned seen);
    string trial = $sformatf("vc%0d passing head from distance %0d", vc, distance);
    int unsigned waiting = serial_count;
    int unsigned passing;
    int unsigned start = cycle;
    make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_EAST), 1);
    passing = stream_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_EAST), 2, 0);
    pass_idle = 0;

    // Request the passing head in the head's allocation cycle
    repeat (3) tick();
    while ((stream_total() != 0 || outstanding.size() != 0) && cycle < start + 100) begin
      void'(pass_stream_cycle(vc, distance));
      tick();
    end
    stream_ssr = '0;
    drain(trial);
    repeat (4) tick();
    if (!check_left_before(passing + 1, waiting, trial)) return;
    $display("router_owner_same_cycle: %s: passing head left %0d cycles after the waiting head's write, waiting head %0d after the passing tail",
             trial, leave_cycle[passing] - write_cycle(waiting),
             leave_cycle[waiting] - leave_cycle[passing+1]);
    if (leave_delay[passing] == 0 && leave_cycle[passing] == write_cycle(waiting) + 2) seen++;
  endtask

  // A two-flit packet from the node waits for an east credit with none due, so its candidate does
  // not count in the view. It is sent on a return of its setup cycle and claims the VC, while a
  // head of higher urgency that landed from the west is taken as the next candidate and gets a
  // credit in its own setup cycle. That head must not be sent until the packet's tail has gone.
  task automatic owner_claim_return_trial(int unsigned vc, inout int unsigned seen);
    string trial = $sformatf("vc%0d head sent on a return", vc);
    int unsigned holder;
    int unsigned waiting;
    exhaust_credits(PORT_EAST, vc, trial);
    holder = serial_count;
    make_packet(PORT_LOCAL, vc, dst_next_stop(PORT_LOCAL, PORT_EAST), 2, 0);
    repeat (10) tick();

    // Land the head in cycle t, and return credits in t and t + 1
    waiting = script_stamped(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_EAST), 1, 3, cycle);
    tick();
    hold_allowance[PORT_EAST][vc] = 2;
    repeat (10) tick();
    hold_credit[PORT_EAST][vc] = 1'b0;
    drain(trial);
    repeat (4) tick();
    if (!check_left_before(holder + 1, waiting, trial)) return;
    $display("router_owner_same_cycle: %s: packet head left %0d cycle(s) after the landing, landed head %0d after the tail",
             trial, leave_cycle[holder] - write_cycle(waiting),
             leave_cycle[waiting] - leave_cycle[holder+1]);
    if (leave_cycle[holder] == write_cycle(waiting) + 1) seen++;
  endtask

  // Case: an output VC released or claimed in the cycle a candidate for it is registered
  task automatic run_router_owner_same_cycle();
    int unsigned released = 0;
    int unsigned held = 0;
    int unsigned passed = 0;
    int unsigned returned = 0;
    int unsigned pass_trials = 0;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = NEVER_AGED;
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = NEVER_AGED;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      owner_release_trial(vc, released);
      owner_held_trial(vc, held);
      if (BYPASS) begin
        for (int unsigned distance = 1; distance <= stream_distances(); distance++) begin
          owner_claim_pass_trial(vc, distance, passed);
          pass_trials++;
        end
        owner_claim_return_trial(vc, returned);
      end
    end
    final_checks();
    $display("router_owner_same_cycle: head granted right after a tail in %0d of %0d, tail held back in %0d of %0d",
             released, NUM_VCS, held, NUM_VCS);
    if (released != NUM_VCS) fail("a head was not granted right after the tail's grant");
    if (BYPASS) begin
      $display("router_owner_same_cycle: passing claim in the head's allocation cycle in %0d of %0d, claim on a return of the setup cycle in %0d of %0d",
               passed, pass_trials, returned, NUM_VCS);
      if (held != NUM_VCS || passed != pass_trials || returned != NUM_VCS) begin
        fail("a trial did not reach its scenario");
      end
    end
  endtask

  // Case: two heads of one class land together from two mesh inputs with different urgency, so
  // neither has a known order and the higher urgency must leave first
  task automatic run_router_land_urgency();
    int unsigned pair_in[4][2] = '{
        '{PORT_SOUTH, PORT_WEST},
        '{PORT_EAST, PORT_WEST},
        '{PORT_NORTH, PORT_EAST},
        '{PORT_NORTH, PORT_SOUTH}
    };
    int unsigned pair_out[4] = '{PORT_NORTH, PORT_NORTH, PORT_SOUTH, PORT_LOCAL};
    int unsigned levels[4][2] = '{'{0, 3}, '{1, 2}, '{2, 3}, '{0, 1}};
    int unsigned serials[2];
    int unsigned urgency[2];
    int unsigned vcs[2];
    int unsigned distance;
    int unsigned high;
    int unsigned trials = 0;
    int unsigned wins = 0;
    string trial;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = NEVER_AGED;
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = NEVER_AGED;
    for (int unsigned pair = 0; pair < 4; pair++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        for (int unsigned level = 0; level < 4; level++) begin
          for (int unsigned swap = 0; swap < 2; swap++) begin
            high = swap;
            urgency[high] = levels[level][1];
            urgency[1-high] = levels[level][0];
            vcs[0] = vc;
            vcs[1] = (level % 2 == 0) ? vc : vc ^ 1;

            // Both scripted flits leave the upstream in one cycle, in port order
            for (int unsigned index = 0; index < 2; index++) begin
              distance = BYPASS ? $urandom_range(2, 1) : 1;
              serials[index] = script_stamped(pair_in[pair][index], vcs[index],
                                              dst_toward(pair_in[pair][index], pair_out[pair]),
                                              distance, urgency[index], cycle);
            end
            trial = $sformatf("%s vc%0d urgency %0d and %s vc%0d urgency %0d to %s",
                              port_name(pair_in[pair][0]), vcs[0], urgency[0],
                              port_name(pair_in[pair][1]), vcs[1], urgency[1],
                              port_name(pair_out[pair]));
            drain(trial);
            repeat (4) tick();
            trials++;
            if (leave_cycle.exists(serials[0]) && leave_cycle.exists(serials[1]) &&
                write_cycle(serials[0]) != write_cycle(serials[1])) begin
              fail($sformatf("%s: the heads were written in different cycles", trial));
            end else if (check_left_before(serials[high], serials[1-high], trial)) begin
              wins++;
            end
          end
        end
      end
    end
    final_checks();
    $display("router_land_urgency: the higher urgency left first in %0d of %0d pairs that landed together",
             wins, trials);
  endtask

  // Case: a VC whose packet changes between the allocation that ordered it and the next one
  // ranks after every VC of its tier whose order is known, whatever its injection time. A packet
  // of higher urgency is granted first, then the packet behind it in the same VC, although injected
  // earlier, loses to a packet of another input whose order is known. A head that lands with an
  // earlier time likewise loses to a waiting head.
  task automatic run_router_order_changed();
    int unsigned rivals[3] = '{PORT_SOUTH, PORT_EAST, PORT_LOCAL};
    int unsigned credits = advertised_out(PORT_NORTH);
    int unsigned first;
    int unsigned behind;
    int unsigned rival;
    int unsigned base;
    int unsigned trials = 0;
    int unsigned ordered = 0;
    string trial;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = NEVER_AGED;
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = NEVER_AGED;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      foreach (rivals[index]) begin
        trial = $sformatf("vc%0d west packet change against %s", vc, port_name(rivals[index]));

        // Three heads wait for north credits, the rival injected last
        exhaust_credits(PORT_NORTH, vc, trial);
        base = received[PORT_NORTH][vc];
        first = stamped_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_NORTH), 1, 1,
                               cycle - 300);
        behind = stamped_packet(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_NORTH), 1, 0,
                                cycle - 200);
        rival = stamped_packet(rivals[index], vc, dst_next_stop(rivals[index], PORT_NORTH), 1, 0,
                               cycle - 100);
        repeat (12) tick();

        // Return the credits one per cycle
        hold_allowance[PORT_NORTH][vc] = credits;
        wait_received(PORT_NORTH, vc, base + 3, 40, trial);
        hold_credit[PORT_NORTH][vc] = 1'b0;
        drain(trial);
        repeat (4) tick();
        trials++;
        if (check_left_before(first, rival, trial) && check_left_before(rival, behind, trial)) begin
          ordered++;
        end
      end
      if (!BYPASS) continue;
      foreach (rivals[index]) begin
        trial = $sformatf("vc%0d landing head against %s", vc, port_name(rivals[index]));

        // A head waits for a north credit, and an earlier one lands in cycle t
        exhaust_credits(PORT_NORTH, vc, trial);
        rival = stamped_packet(rivals[index], vc, dst_next_stop(rivals[index], PORT_NORTH), 1, 0,
                               cycle - 100);
        repeat (10) tick();
        behind = script_stamped(PORT_WEST, vc, dst_next_stop(PORT_WEST, PORT_NORTH), 1, 0,
                                cycle - 200);

        // Return one credit in t + 1
        repeat (2) tick();
        hold_allowance[PORT_NORTH][vc] = 1;
        repeat (8) tick();
        hold_credit[PORT_NORTH][vc] = 1'b0;
        drain(trial);
        repeat (4) tick();
        trials++;
        if (check_left_before(rival, behind, trial)) ordered++;
      end
    end
    final_checks();
    $display("router_order_changed: the VC of known order went first in %0d of %0d trials",
             ordered, trials);
  endtask

  // Case: an aged head from the node against two-flit packets that pass the router on its output
  // VC while the credits of that VC return one at a time. No passing head may take the VC after
  // the head aged, and the head keeps the head-of-line bound and the claim limit. In at least one
  // phase per VC and distance the head must age.
  task automatic run_router_aged_pass_returns();
    localparam int unsigned STREAM_FLITS = 2;
    localparam int unsigned STREAM_PACKETS = 30;
    localparam int unsigned TRIAL_LIMIT = 1500;
    int unsigned vcs[2] = '{VC_LAT_REQ, VC_BULK_REQ};
    string trial;
    bit aged;
    bit aged_any;
    regs_rtr_cfg.aging_threshold[CLASS_LATENCY] = AGING_W'(2);
    regs_rtr_cfg.aging_threshold[CLASS_BULK] = AGING_W'(3);
    for (int unsigned distance = 1; distance <= stream_distances(); distance++) begin
      foreach (vcs[index]) begin
        aged_any = 1'b0;
        for (int unsigned period = 2; period <= 3; period++) begin
          for (int unsigned phase = 0; phase < period; phase++) begin
            trial = $sformatf("two-flit stream from distance %0d, return every %0d cycles, phase %0d",
                              distance, period, phase);
            credit_return_trial(trial, vcs[index], distance, STREAM_FLITS, STREAM_PACKETS, period,
                                phase, TRIAL_LIMIT, aged);
            aged_any |= aged;
          end
        end
        if (!aged_any) begin
          fail($sformatf("local vc%0d head was never aged at distance %0d, so the case was not exercised",
                         vcs[index], distance));
        end
      end
    end
    final_checks();
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "router_random";
    $display("%s: hop limit %0d, router %0d at (%0d,%0d)", case_name, HOP_LIMIT, NODE_ID, MY_X,
             MY_Y);
    cycle = 0;
    longest_loss = 0;
    error_count = 0;
    serial_count = 0;
    packet_count = 0;
    delivered_count = 0;
    reset_router(case_name == "router_reset");
    case (case_name)
      "router_random": run_router_random();
      "router_last_credit": run_router_last_credit();
      "router_reset": run_router_reset();
      "router_urgency": run_router_urgency();
      "router_landing": run_router_landing();
      "router_head_bound": run_router_head_bound();
      "router_stream": run_router_stream();
      "router_aged_clear": run_router_aged_clear();
      "router_claim_stream": run_router_claim_stream();
      "router_single_flit_pass": run_router_single_flit_pass();
      "router_aged_saturate": run_router_aged_saturate();
      "router_time_wrap": run_router_time_wrap();
      "router_owner_same_cycle": run_router_owner_same_cycle();
      "router_land_urgency": run_router_land_urgency();
      "router_order_changed": run_router_order_changed();
      "router_aged_pass_returns": run_router_aged_pass_returns();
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
    #(10 * 200000);
    $display("ERROR simulation time limit reached");
    $display("FAIL %s", case_name);
    $fatal(1);
  end

endmodule
