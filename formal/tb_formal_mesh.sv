// Random and directed runs of the proof environment

module tb_formal_mesh;
  import wp_pkg::*;
  import wp_formal_pkg::*;

  parameter int unsigned MESH_X = 4;
  parameter int unsigned MESH_Y = 1;
  parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT;
  parameter int unsigned ITERATIONS = 200;
  parameter int unsigned TRAFFIC_CYCLES = 300;
  parameter int unsigned DRAIN_LIMIT = 400;

  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam int unsigned DST_W = $clog2(NUM_NODES);

  // Head-of-line bound N(c) of the latency class with a hop limit above 1
  localparam int unsigned LATENCY_WINDOW = THRESHOLD_LATENCY + 2 + 2 * (NUM_PORTS * NUM_VCS + 1);

  // Add the ejection credit flop, the traversal cycle and the ejection count flop
  localparam int unsigned DELIVERY_LIMIT = LATENCY_WINDOW + 3;

  logic clk_noc;
  logic rst_noc_n;
  logic [NUM_NODES-1:0] inject_valid;
  vc_t [NUM_NODES-1:0] inject_vc;
  logic [NUM_NODES-1:0][DST_W-1:0] inject_dst;
  logic [NUM_NODES-1:0][DATA_FLITS_W-1:0] inject_data_flits;
  logic [NUM_NODES-1:0][URGENCY_W-1:0] inject_urgency;
  logic [NUM_NODES-1:0] inject_watch;
  logic [NUM_NODES-1:0][NUM_VCS-1:0] eject_pop;
  logic watch_injected;
  logic watch_delivered;

  wp_formal_mesh #(
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .HOP_LIMIT(HOP_LIMIT)
  ) u_formal (
      .clk_noc          (clk_noc),
      .rst_noc_n        (rst_noc_n),
      .inject_valid     (inject_valid),
      .inject_vc        (inject_vc),
      .inject_dst       (inject_dst),
      .inject_data_flits(inject_data_flits),
      .inject_urgency   (inject_urgency),
      .inject_watch     (inject_watch),
      .eject_pop        (eject_pop),
      .watch_injected   (watch_injected),
      .watch_delivered  (watch_delivered)
  );

  initial clk_noc = 1'b0;
  always #5 clk_noc = ~clk_noc;

  // Stimulus knobs of the current random iteration, in percent
  int unsigned inject_rate;
  int unsigned pop_rate;
  int unsigned watch_rate;
  bit draining;

  // Single-flit packets queued per node by a directed case
  typedef struct {
    int unsigned vc;
    int unsigned dst;
    bit watch;
  } packet_t;

  bit directed;
  packet_t node_queue[NUM_NODES][$];
  logic [NUM_NODES-1:0][NUM_VCS-1:0] directed_pop;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Drive new inputs away from the active edge
  always @(negedge clk_noc) begin
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      if (directed) begin
        inject_valid[n] = node_queue[n].size() != 0;
        inject_vc[n] = inject_valid[n] ? vc_t'(node_queue[n][0].vc) : '0;
        inject_dst[n] = inject_valid[n] ? DST_W'(node_queue[n][0].dst) : '0;
        inject_data_flits[n] = '0;
        inject_urgency[n] = '0;
        inject_watch[n] = inject_valid[n] && node_queue[n][0].watch;
        eject_pop[n] = directed_pop[n];
      end else begin
        inject_valid[n] = chance(inject_rate);
        inject_vc[n] = vc_t'($urandom_range(NUM_VCS - 1));

        // While draining, only finish packets already started, so no output VC stays held
        if (draining) begin
          inject_valid[n] = 1'b0;
          for (int unsigned v = 0; v < NUM_VCS; v++) begin
            if (u_formal.packet_left_q[n][v] != '0) begin
              inject_valid[n] = 1'b1;
              inject_vc[n] = vc_t'(v);
            end
          end
        end
        inject_dst[n] = DST_W'($urandom_range(NUM_NODES - 1));
        inject_data_flits[n] = DATA_FLITS_W'($urandom_range(7));
        inject_urgency[n] = URGENCY_W'($urandom_range(3));
        inject_watch[n] = chance(watch_rate);
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          eject_pop[n][v] = draining || chance(pop_rate);
        end
      end
    end
  end

  // Retire a queued packet once its node sends it
  always @(posedge clk_noc) begin
    if (u_formal.rst_env_n && directed) begin
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        if (u_formal.inject_send[n]) void'(node_queue[n].pop_front());
      end
    end
  end

  // Count flits that pass a router in bypass, so a run shows that bypass was exercised
  int unsigned passes;
  logic [NUM_NODES-1:0][NUM_DIRS-1:0] router_pass;

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_pass
    assign router_pass[n] = u_formal.u_mesh.gen_node[n].u_router.u_formal_checker.pass_out;
  end

  initial passes = 0;

  always @(posedge clk_noc) begin
    if (u_formal.rst_env_n) passes += $countones(router_pass);
  end

  // Count the flits ejected per node and VC
  int unsigned ejected[NUM_NODES][NUM_VCS];

  always @(posedge clk_noc) begin
    if (u_formal.rst_env_n) begin
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        if (u_formal.rtr_node_flit[n].valid) ejected[n][u_formal.rtr_node_flit[n].flit.vc]++;
      end
    end
  end

  string case_name;
  int unsigned failures;
  int unsigned delivered;

  task automatic reset_mesh();
    rst_noc_n = 1'b0;
    repeat (2) @(posedge clk_noc);
    @(negedge clk_noc);
    rst_noc_n = 1'b1;
  endtask

  function automatic packet_t packet(int unsigned vc, int unsigned dst, bit watch = 1'b0);
    packet_t value;
    value.vc = vc;
    value.dst = dst;
    value.watch = watch;
    return value;
  endfunction

  task automatic run_random();
    for (int unsigned iteration = 0; iteration < ITERATIONS; iteration++) begin
      int unsigned wait_cycles;

      // Pick the load and the backpressure of this iteration
      inject_rate = $urandom_range(20, 100);
      pop_rate = $urandom_range(10, 100);
      watch_rate = $urandom_range(1, 10);
      draining = 1'b0;

      // Reset between iterations, since one packet is watched per run
      reset_mesh();
      repeat (TRAFFIC_CYCLES) @(posedge clk_noc);

      // Drain the mesh and wait for the watched packet
      draining = 1'b1;
      wait_cycles = 0;
      while (!watch_delivered && (wait_cycles < DRAIN_LIMIT)) begin
        @(posedge clk_noc);
        wait_cycles++;
      end
      if (watch_injected && !watch_delivered) begin
        $display("%s: iteration %0d: watched packet not delivered within %0d drain cycles",
                 case_name, iteration, DRAIN_LIMIT);
        failures++;
      end
      if (watch_delivered) delivered++;
    end

    // Require that most runs carried a watched packet through the mesh
    $display("%s: %0d of %0d iterations delivered their watched packet", case_name, delivered,
             ITERATIONS);
    if (delivered < ITERATIONS / 2) begin
      $display("%s: too few watched packets", case_name);
      failures++;
    end
    $display("%s: %0d flits passed a router in bypass", case_name, passes);

    // A 2x2 mesh has no straight path past a router, so only a longer side can bypass
    if (HOP_LIMIT > 1 && (MESH_X > 2 || MESH_Y > 2) && passes == 0) begin
      $display("%s: no flit passed a router with a hop limit of %0d", case_name, HOP_LIMIT);
      failures++;
    end
  endtask

  // A head H at the local input of router 1 waits for its one VC 0 credit while
  // the local candidates of router 1 are flits that stand behind a flit with no
  // credit at the west and east inputs. Bulk packets of the same input hold their
  // credits. Once the credit is back, H must be delivered within DELIVERY_LIMIT.
  task automatic run_hol_pending_candidate();
    int unsigned pop_cycle;
    int unsigned bulk_before;
    int unsigned wait_cycles;

    if (MESH_X != 4 || MESH_Y != 1 || HOP_LIMIT != 3) begin
      $display("%s: needs the 1x4 row with a hop limit of 3", case_name);
      failures++;
      return;
    end
    directed = 1'b1;
    directed_pop = '0;
    reset_mesh();

    // Fill the VC 0 ejection buffers of nodes 0, 1 and 2
    $display("%s: filling the VC 0 ejection buffers", case_name);
    for (int unsigned i = 0; i < 4; i++) begin
      node_queue[0].push_back(packet(0, 0));
      node_queue[1].push_back(packet(0, 1));
      node_queue[2].push_back(packet(0, 2));
    end
    repeat (15) @(posedge clk_noc);

    // Use up the VC 0 credits of router 1 toward both neighbours, then queue H
    $display("%s: parking H at the local input of router 1", case_name);
    for (int unsigned i = 0; i < 3; i++) begin
      node_queue[1].push_back(packet(0, 0));
      node_queue[1].push_back(packet(0, 2));
    end
    node_queue[1].push_back(packet(0, 1, 1'b1));
    repeat (20) @(posedge clk_noc);

    // Park two flits on VC 0 of each mesh input of router 1, the first without a credit
    $display("%s: parking two flits at the west and east inputs of router 1", case_name);
    node_queue[0].push_back(packet(0, 2));
    node_queue[0].push_back(packet(0, 1));
    node_queue[2].push_back(packet(0, 0));
    node_queue[2].push_back(packet(0, 1));
    repeat (15) @(posedge clk_noc);

    // Stream bulk packets from node 1 west and east, popped at once
    $display("%s: starting the bulk streams from node 1", case_name);
    directed_pop[0][2] = 1'b1;
    directed_pop[2][3] = 1'b1;
    fork
      begin
        for (int unsigned i = 0; i < 200; i++) begin
          while (node_queue[1].size() > 2) @(posedge clk_noc);
          node_queue[1].push_back(packet(2, 0));
          node_queue[1].push_back(packet(3, 2));
        end
      end
    join_none
    repeat (30) @(posedge clk_noc);

    // Check that H waited and the streams ran before its credit comes back
    bulk_before = ejected[0][2] + ejected[2][3];
    if (!watch_injected || watch_delivered) begin
      $display("%s: H was not waiting at router 1 (injected %0b, delivered %0b)", case_name,
               watch_injected, watch_delivered);
      failures++;
    end
    if (ejected[0][2] == 0 || ejected[2][3] == 0) begin
      $display("%s: bulk streams did not run (VC 2 %0d, VC 3 %0d flits)", case_name,
               ejected[0][2], ejected[2][3]);
      failures++;
    end

    // Return one VC 0 ejection credit at node 1
    @(negedge clk_noc);
    $display("%s: returning one VC 0 credit to router 1", case_name);
    directed_pop[1][0] = 1'b1;
    @(posedge clk_noc);
    @(negedge clk_noc);
    directed_pop[1][0] = 1'b0;

    // Wait for H, then keep the streams going so the loss bound keeps being checked
    wait_cycles = 1;
    while (!watch_delivered && wait_cycles < DELIVERY_LIMIT) begin
      @(posedge clk_noc);
      wait_cycles++;
    end
    if (watch_delivered) begin
      $display("%s: H delivered %0d cycles after its credit was returned, limit %0d", case_name,
               wait_cycles, DELIVERY_LIMIT);
    end else begin
      $display("%s: H not delivered within %0d cycles of its credit", case_name,
               DELIVERY_LIMIT);
      failures++;
    end
    repeat (120 - wait_cycles) @(posedge clk_noc);
    $display("%s: %0d bulk flits delivered while H waited for its credit, %0d in all", case_name,
             bulk_before, ejected[0][2] + ejected[2][3]);
    $display("%s: %0d flits passed a router in bypass", case_name, passes);
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "formal_sva";
    failures = 0;
    delivered = 0;
    directed = 1'b0;
    directed_pop = '0;
    draining = 1'b0;
    inject_rate = 50;
    pop_rate = 50;
    watch_rate = 0;

    if (case_name == "hol_pending_candidate") begin
      run_hol_pending_candidate();
    end else begin
      run_random();
    end

    if (failures == 0) $display("PASS %s", case_name);
    else $display("FAIL %s", case_name);
    $finish;
  end

endmodule
