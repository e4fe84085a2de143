// Mesh testbench

module tb_mesh;
  import wp_pkg::*;

  parameter int unsigned MESH_X = 2;
  parameter int unsigned MESH_Y = 2;
  parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT;
  parameter bit ROUTERS_ONLY = 1'b0;

  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam node_table_t NODE_TABLE = default_node_table(MESH_X, MESH_Y, ROUTERS_ONLY);

  // Flit serial numbers ride in the head's side field, which the routers never read
  localparam int unsigned SERIAL_LSB = 216;
  localparam int unsigned SERIAL_W = 32;

  localparam int unsigned STARVE_LIMIT = 3000;
  localparam int unsigned DRAIN_LIMIT = 10000;
  localparam int unsigned MAX_ERRORS_SHOWN = 20;

  typedef struct packed {
    logic [31:0] serial;
    logic [31:0] packet;
    logic [31:0] inject_cycle;
    node_t src;
    node_t dst;
    flit_t flit;
  } flit_rec_t;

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

  // Ejection side: the node's buffer behind each router's local output
  int unsigned occupancy[NUM_NODES][NUM_VCS];
  int unsigned release_q[NUM_NODES][NUM_VCS][$];
  int unsigned last_release[NUM_NODES][NUM_VCS];
  int unsigned release_delay_max[NUM_NODES];
  int unsigned received[NUM_NODES][NUM_VCS];
  int unsigned eject_cycle_q[$];
  int open_packet[NUM_NODES][NUM_VCS];

  function automatic void fail(string message);
    error_count++;
    if (error_count <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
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
                                      int unsigned length);
    flit_rec_t record;
    head_t head;
    packet_count++;
    for (int unsigned index = 0; index < length; index++) begin
      record = '0;
      record.serial = serial_count++;
      record.packet = packet_count;
      record.src = node_t'(src);
      record.dst = node_t'(dst);
      record.flit.vc = vc_t'(vc);
      record.flit.head = (index == 0);
      record.flit.tail = (index == length - 1);
      if (index == 0) begin
        head = payload_to_head(random_payload());
        head.dst = node_t'(dst);
        head.src = node_t'(src);
        head.tclass = class_of_vc(vc_t'(vc));
        head.mtype = msg_type_e'({vc[0], 1'($urandom_range(1, 0))});
        head.data_flits = DATA_FLITS_W'(length - 1);
        record.flit.payload = head_to_payload(head);
      end else begin
        record.flit.payload = random_payload();
      end
      record.flit.payload[SERIAL_LSB+:SERIAL_W] = record.serial;
      pending_q[src][vc].push_back(record);
    end
  endfunction

  // Check one flit ejected at a node against the reference model
  function automatic void check_ejection(int unsigned node, flit_t flit);
    int unsigned serial = flit.payload[SERIAL_LSB+:SERIAL_W];
    int unsigned vc = flit.vc;
    int unsigned release_at;
    flit_rec_t   record;
    if ($isunknown(flit)) begin
      fail($sformatf("flit with unknown bits: %h", flit));
      return;
    end
    if (!outstanding.exists(serial)) begin
      fail($sformatf(
           "node %0d vc%0d: flit serial %0d was never sent or arrived twice", node, vc, serial));
      return;
    end
    record = outstanding[serial];
    outstanding.delete(serial);
    if (node != record.dst) begin
      fail($sformatf(
           "flit %0d (packet %0d, %0d to %0d) ejected at node %0d",
           serial,
           record.packet,
           record.src,
           record.dst,
           node
           ));
    end
    if (flit !== record.flit) begin
      fail($sformatf(
           "flit %0d ejected on vc%0d head %0b tail %0b, sent vc%0d head %0b tail %0b%s",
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

    // Order per source, destination and VC
    if (order_q[record.src][record.dst][record.flit.vc].size() == 0 ||
        order_q[record.src][record.dst][record.flit.vc][0] != serial) begin
      fail($sformatf(
           "flit %0d (%0d to %0d vc%0d) delivered out of order",
           serial,
           record.src,
           record.dst,
           record.flit.vc
           ));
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
        fail($sformatf(
             "node %0d vc%0d: head of packet %0d inside packet %0d",
             node,
             vc,
             record.packet,
             open_packet[node][vc]
             ));
      end
      open_packet[node][vc] = flit.tail ? -1 : int'(record.packet);
    end else begin
      if (open_packet[node][vc] != int'(record.packet)) begin
        fail($sformatf(
             "node %0d vc%0d: body flit of packet %0d while packet %0d is open",
             node,
             vc,
             record.packet,
             open_packet[node][vc]
             ));
      end
      if (flit.tail) open_packet[node][vc] = -1;
    end

    // Ejection buffer space
    occupancy[node][vc]++;
    received[node][vc]++;
    if (occupancy[node][vc] > EJECT_DEPTH) begin
      fail($sformatf("node %0d vc%0d: flit %0d arrived at a full ejection buffer", node, vc, serial
           ));
    end
    release_at = cycle + $urandom_range(release_delay_max[node], 0);
    if (release_at > last_release[node][vc]) last_release[node][vc] = release_at;
    release_q[node][vc].push_back(last_release[node][vc]);
    eject_cycle_q.push_back(cycle);
    delivered_count++;
  endfunction

  // One clock edge: observe the cycle that ended, then drive the next one
  function automatic void step();
    logic [NUM_NODES-1:0][NUM_VCS-1:0] credit_next;
    link_t [NUM_NODES-1:0] flit_next;
    int unsigned candidates[$];
    int unsigned vc;

    // Observe ejections
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      if ($isunknown(rtr_node_flit[node].valid)) begin
        fail($sformatf("node %0d ejection valid is unknown", node));
      end else if (rtr_node_flit[node].valid) begin
        check_ejection(node, rtr_node_flit[node].flit);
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
            fail($sformatf(
                 "node %0d vc%0d: injection credit returned beyond %0d", node, channel, VC_DEPTH));
            up_credit[node][channel] = VC_DEPTH;
          end
        end
      end
    end

    // Return ejection credits, at most one per VC per cycle
    credit_next = '0;
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (release_q[node][channel].size() != 0 && release_q[node][channel][0] <= cycle) begin
          void'(release_q[node][channel].pop_front());
          occupancy[node][channel]--;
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
        last_inject_cycle = cycle + 1;
        flit_next[node].valid = 1'b1;
        flit_next[node].flit = pending_q[node][vc][0].flit;
        outstanding[pending_q[node][vc][0].serial] = pending_q[node][vc][0];
        order_q[node][pending_q[node][vc][0].dst][vc].push_back(pending_q[node][vc][0].serial);
        void'(pending_q[node][vc].pop_front());
        up_credit[node][vc]--;
      end
    end
    node_rtr_flit <= flit_next;

    // Starvation watchdog on the oldest flit in the mesh
    if (cycle % 256 == 0) begin
      foreach (outstanding[serial]) begin
        if (cycle > outstanding[serial].inject_cycle + STARVE_LIMIT) begin
          fail($sformatf(
               "flit %0d (%0d to %0d vc%0d) in the mesh for over %0d cycles",
               serial,
               outstanding[serial].src,
               outstanding[serial].dst,
               outstanding[serial].flit.vc,
               STARVE_LIMIT
               ));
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
    while ((pending_total() != 0 || outstanding.size() != 0) && cycle < start + DRAIN_LIMIT) begin
      tick();
    end
    if (pending_total() != 0 || outstanding.size() != 0) begin
      fail($sformatf(
           "drain: %0d flits queued and %0d in the mesh after %0d cycles",
           pending_total(),
           outstanding.size(),
           DRAIN_LIMIT
           ));
    end
    repeat (60) tick();
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        if (up_credit[node][channel] != VC_DEPTH) begin
          fail($sformatf(
               "node %0d vc%0d: %0d of %0d injection credits back after drain",
               node,
               channel,
               up_credit[node][channel],
               VC_DEPTH
               ));
        end
        if (open_packet[node][channel] >= 0) begin
          fail($sformatf(
               "node %0d vc%0d: packet %0d has no tail", node, channel, open_packet[node][channel]
               ));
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
      for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
        up_credit[node][channel] = VC_DEPTH;
        occupancy[node][channel] = 0;
        last_release[node][channel] = 0;
        received[node][channel] = 0;
        open_packet[node][channel] = -1;
        pending_q[node][channel].delete();
        release_q[node][channel].delete();
      end
    end
    repeat (5) begin
      @(negedge clk_noc);
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        if (rtr_node_flit[node].valid !== 1'b0 || rtr_node_credit[node] !== '0) begin
          fail($sformatf("node %0d local port sends a flit or credit in reset", node));
        end
      end
    end

    // Queue a packet on every node and VC, so the first cycle after reset carries flits
    if (offer_first) begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          make_packet(node, channel, $urandom_range(NUM_NODES - 1, 0), $urandom_range(
                      MAX_DATA_FLITS + 1, 1));
        end
      end
    end
    rst_noc_n = 1'b1;
    running   = 1'b1;
    repeat (2) tick();
  endtask

  // Case: random packets between random nodes with random ejection backpressure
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
          case ($urandom_range(
              3, 0
          ))
            0: release_delay_max[node] = 0;
            1: release_delay_max[node] = 3;
            2: release_delay_max[node] = 10;
            default: release_delay_max[node] = 25;
          endcase
        end
      end
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        for (int unsigned channel = 0; channel < NUM_VCS; channel++) begin
          if (pending_q[node][channel].size() < 2 && packet_count < packet_budget && $urandom_range(
                  99, 0
              ) < gen_rate[node]) begin
            make_packet(node, channel, $urandom_range(NUM_NODES - 1, 0), $urandom_range(
                        MAX_DATA_FLITS + 1, 1));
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

  task automatic run_random(int unsigned packet_budget);
    int unsigned start = cycle;
    random_traffic(packet_budget, 100000);
    drain_and_check();
    $display("%s: %0d packets, %0d flits delivered in %0d cycles", case_name, packet_count,
             delivered_count, cycle - start);
  endtask

  // Case: reset in mid-traffic, then traffic from the first cycle after reset
  task automatic run_reset();
    for (int unsigned round = 0; round < 3; round++) begin
      random_traffic(packet_count + 300, 200 + $urandom_range(200, 0));
      $display("%s: reset %0d with %0d flits in the mesh", case_name, round, outstanding.size());
      #($urandom_range(9, 1));
      reset_mesh(1'b1);
    end
    run_random(packet_count + 600);
  endtask

  // Case: one VC streams from the west end to the east end (design review R3)
  task automatic run_chain_stream();
    localparam int unsigned STREAM_FLITS = 300;
    localparam int unsigned WARM_UP_FLITS = 40;
    localparam int unsigned MEASURED_FLITS = 240;
    int unsigned first;
    int unsigned last;
    real rate;
    for (int unsigned index = 0; index < STREAM_FLITS / (MAX_DATA_FLITS + 1); index++) begin
      make_packet(0, VC_BULK_RSP, NUM_NODES - 1, MAX_DATA_FLITS + 1);
    end
    drain_and_check();
    if (eject_cycle_q.size() < WARM_UP_FLITS + MEASURED_FLITS) begin
      fail($sformatf("only %0d flits ejected", eject_cycle_q.size()));
    end else begin
      first = eject_cycle_q[WARM_UP_FLITS];
      last  = eject_cycle_q[WARM_UP_FLITS+MEASURED_FLITS-1];
      rate  = real'(MEASURED_FLITS - 1) / real'(last - first);
      $display("chain_stream: %0d flits in %0d cycles after warm-up, %0.3f flits per cycle",
               MEASURED_FLITS, last - first + 1, rate);
      if (last - first != MEASURED_FLITS - 1) begin
        fail($sformatf("stream rate %0.3f flits per cycle, expected 1.0", rate));
      end
    end
  endtask

  // Case: one flit corner to corner on an empty mesh
  task automatic run_zero_load();
    localparam int unsigned LIMIT_MIN = 20;
    localparam int unsigned LIMIT_DEFAULT = 8;
    int unsigned limit = (HOP_LIMIT == 1) ? LIMIT_MIN : LIMIT_DEFAULT;
    int unsigned inject;
    int unsigned latency;
    repeat (10) tick();
    make_packet(0, VC_LAT_REQ, NUM_NODES - 1, 1);
    drain_and_check();
    inject = last_inject_cycle;
    if (eject_cycle_q.size() != 1) begin
      fail($sformatf("%0d flits ejected, expected one", eject_cycle_q.size()));
    end else begin
      latency = eject_cycle_q[0] - inject - 2;
      $display(
          "FIGURE zero_load_corner_to_corner: %0d cycles (target <=20 min build, <=8 default build)",
          latency);
      if (latency > limit) begin
        fail($sformatf("zero-load latency %0d cycles exceeds %0d", latency, limit));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "mesh_random";
    $display("%s: %0dx%0d mesh, hop limit %0d", case_name, MESH_X, MESH_Y, HOP_LIMIT);
    cycle = 0;
    error_count = 0;
    serial_count = 0;
    packet_count = 0;
    delivered_count = 0;
    reset_mesh(1'b0);
    case (case_name)
      "chain_stream": run_chain_stream();
      "mesh_2x2_random": run_random(3000);
      "mesh_6x6_random": run_random(5000);
      "mesh_2x2_reset": run_reset();
      "zero_load_6x6": run_zero_load();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    if (error_count == 0) begin
      $display("PASS %s", case_name);
    end else begin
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
