// Random-stimulus run of the proof environment

module tb_formal_mesh;
  import wp_pkg::*;

  parameter int unsigned MESH_X = 4;
  parameter int unsigned MESH_Y = 1;
  parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT;
  parameter int unsigned ITERATIONS = 200;
  parameter int unsigned TRAFFIC_CYCLES = 300;
  parameter int unsigned DRAIN_LIMIT = 400;

  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam int unsigned DST_W = $clog2(NUM_NODES);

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

  // Stimulus knobs of the current iteration, in percent
  int unsigned inject_rate;
  int unsigned pop_rate;
  int unsigned watch_rate;
  bit draining;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Drive new random inputs away from the active edge
  always @(negedge clk_noc) begin
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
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

  // Count flits that pass a router in bypass, so a run shows that bypass was exercised
  int unsigned passes;
  logic [NUM_NODES-1:0][NUM_DIRS-1:0] router_pass;

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_pass
    assign router_pass[n] = u_formal.u_mesh.gen_node[n].u_router.u_formal_checker.pass_out;
  end

  initial passes = 0;

  always @(posedge clk_noc) begin
    if (rst_noc_n) passes += $countones(router_pass);
  end

  string case_name;
  int unsigned failures;
  int unsigned delivered;

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "formal_sva";
    failures = 0;
    delivered = 0;
    draining = 1'b0;
    inject_rate = 50;
    pop_rate = 50;
    watch_rate = 0;

    for (int unsigned iteration = 0; iteration < ITERATIONS; iteration++) begin
      int unsigned wait_cycles;

      // Pick the load and the backpressure of this iteration
      inject_rate = $urandom_range(20, 100);
      pop_rate = $urandom_range(10, 100);
      watch_rate = $urandom_range(1, 10);
      draining = 1'b0;

      // Reset between iterations, since one packet is watched per run
      rst_noc_n = 1'b0;
      repeat (2) @(posedge clk_noc);
      @(negedge clk_noc);
      rst_noc_n = 1'b1;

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
    if (failures == 0) $display("PASS %s", case_name);
    else $display("FAIL %s", case_name);
    $finish;
  end

endmodule
