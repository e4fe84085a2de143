// Regulator unit testbench

`timescale 1ns / 1ps

module tb_qos_reg;

  import wp_pkg::*;

  localparam int unsigned MAX_PACKET_BYTES = 128;
  localparam int unsigned TRACE_DEPTH = 8;
  localparam int unsigned WAITED_CAP = 8191;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned MAX_ERRORS = 20;

  // Balance floor of -128 bytes, in 1/16 byte
  localparam longint BALANCE_FLOOR = -16 * 128;

  // One bucket of the reference model, balance in 1/16 byte
  typedef struct {
    longint balance;
    int unsigned waited;
    bit enable_q;
    bit floored;
    bit pass;
    logic [URGENCY_W-1:0] urgency;
  } bucket_model_t;

  // One cycle of one class, kept for failure reports
  typedef struct {
    longint cycle;
    bucket_cfg_t cfg;
    bit waiting;
    bit spend;
    int unsigned bytes;
    bit dut_pass;
    logic [URGENCY_W-1:0] dut_urgency;
    bit model_pass;
    logic [URGENCY_W-1:0] model_urgency;
    longint model_balance;
    int unsigned model_waited;
  } trace_t;

  // Clock, reset and device under test
  logic clk_noc = 1'b0;
  logic rst_noc_n = 1'b1;
  bucket_cfg_t [NUM_CLASSES-1:0] cfg = '0;
  logic [NUM_CLASSES-1:0] ni_reg_wait = '0;
  logic [NUM_CLASSES-1:0] ni_reg_spend = '0;
  logic [NUM_CLASSES-1:0][BYTES_W-1:0] ni_reg_bytes = '0;
  logic [NUM_CLASSES-1:0] reg_ni_pass;
  logic [NUM_CLASSES-1:0][URGENCY_W-1:0] reg_ni_urgency;

  always #5 clk_noc = ~clk_noc;

  wp_qos_reg u_dut (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .regs_reg_cfg(cfg),
      .ni_reg_wait(ni_reg_wait),
      .ni_reg_spend(ni_reg_spend),
      .ni_reg_bytes(ni_reg_bytes),
      .reg_ni_pass(reg_ni_pass),
      .reg_ni_urgency(reg_ni_urgency)
  );

  // Case state
  string case_name;
  bit trace_all = 1'b0;
  int unsigned errors = 0;
  longint cycle = 0;
  longint cycles_since_reset = 0;
  bit first_cycle = 1'b0;
  bit in_reset = 1'b0;
  int unsigned reset_left = 0;
  bucket_cfg_t [NUM_CLASSES-1:0] cfg_target = '0;

  // Initiator side of each class
  bit has_packet[NUM_CLASSES];
  int unsigned packet_bytes[NUM_CLASSES];
  longint packet_since[NUM_CLASSES];
  int unsigned offer_pct[NUM_CLASSES];
  int unsigned take_pct[NUM_CLASSES];
  int unsigned drop_permille[NUM_CLASSES];
  int unsigned fixed_bytes[NUM_CLASSES];

  // Reference model
  bucket_model_t model[NUM_CLASSES];
  bit model_failed[NUM_CLASSES];
  longint mismatch_cycles[NUM_CLASSES];

  // Window bound tracker
  bucket_cfg_t window_cfg[NUM_CLASSES];
  int unsigned window_settle[NUM_CLASSES];
  bit window_active[NUM_CLASSES];
  longint window_sum[NUM_CLASSES];
  longint window_length[NUM_CLASSES];
  longint window_low[NUM_CLASSES];
  longint window_worst[NUM_CLASSES];

  // Totals and coverage
  longint bytes_total[NUM_CLASSES];
  longint packets_total[NUM_CLASSES];
  longint held_cycles[NUM_CLASSES];
  longint urgency_seen[NUM_CLASSES][4];
  longint escalated_seen[NUM_CLASSES];
  longint escalated_low_seen[NUM_CLASSES];
  longint enable_edge_spends = 0;
  longint first_cycle_spends = 0;
  longint resets_done = 0;
  longint longest_wait[NUM_CLASSES];
  longint floor_hits[NUM_CLASSES];

  trace_t trace[NUM_CLASSES][TRACE_DEPTH];

  function automatic void report_error(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR qos_%s cycle %0d: %s", case_name, cycle, message);
  endfunction

  function automatic string cfg_text(bucket_cfg_t bucket);
    return $sformatf("enable %0d soft %0d rate %0d depth %0d escalate %0d", bucket.enable,
                     bucket.mode, bucket.rate, bucket.depth, bucket.escalate);
  endfunction

  // Urgency table of the specification
  function automatic logic [URGENCY_W-1:0] urgency_of(bucket_cfg_t bucket, longint balance,
                                                      int unsigned waited);
    bit escalated = bucket.escalate != 0 && waited > int'(bucket.escalate);
    bit upper_half = balance >= 8 * longint'(bucket.depth);
    if (!bucket.enable) return 2'd0;
    if (bucket.mode == REG_MODE_SOFT && balance < 0) return 2'd0;
    if (escalated && upper_half) return 2'd3;
    if (escalated || upper_half) return 2'd2;
    return 2'd1;
  endfunction

  // Model state in the first cycle after a reset
  function automatic bucket_model_t model_reset(bucket_cfg_t bucket);
    bucket_model_t state;
    state.balance = 16 * longint'(bucket.depth);
    state.waited = 0;
    state.enable_q = 1'b0;
    state.floored = 1'b0;
    state.pass = 1'b1;
    state.urgency = urgency_of(bucket, state.balance, 0);
    return state;
  endfunction

  // Model flops after one cycle; pass and urgency are the values of the next cycle
  function automatic bucket_model_t model_step(bucket_model_t state, bucket_cfg_t bucket,
                                               bit waiting, bit spend, int unsigned bytes);
    bucket_model_t updated = state;
    longint depth16 = 16 * longint'(bucket.depth);
    longint spent = spend ? 16 * longint'(bytes) : 0;

    // Refill, spend, then cap at DEPTH and clamp at the floor
    updated.floored = 1'b0;
    if (!bucket.enable) begin
      updated.balance = depth16;
    end else begin
      updated.balance = state.balance + longint'(bucket.rate) - spent;
      if (updated.balance > depth16) updated.balance = depth16;
      if (updated.balance < BALANCE_FLOOR) begin
        updated.balance = BALANCE_FLOOR;
        updated.floored = 1'b1;
      end
    end

    // Count passing waits of the head packet
    if (!waiting || spend) updated.waited = 0;
    else if (state.pass && state.waited < WAITED_CAP) updated.waited = state.waited + 1;

    updated.enable_q = bucket.enable;
    updated.pass = !bucket.enable || bucket.mode == REG_MODE_SOFT || updated.balance >= 0;
    updated.urgency = urgency_of(bucket, updated.balance, updated.waited);
    return updated;
  endfunction

  function automatic int unsigned pick_bytes(int unsigned klass);
    int unsigned size;
    if (fixed_bytes[klass] != 0) return fixed_bytes[klass];
    size = $urandom_range(0, 5);
    return $urandom_range(1, MAX_PACKET_BYTES >> size) << size;
  endfunction

  function automatic void dump_trace(int unsigned klass);
    for (int unsigned age = TRACE_DEPTH; age > 0; age--) begin
      trace_t entry;
      if (cycle - age + 1 < 0) continue;
      entry = trace[klass][(cycle - age + 1) % TRACE_DEPTH];
      if (entry.cycle != cycle - age + 1) continue;
      $display("TRACE cycle %0d class %0d: %s wait %0d spend %0d bytes %0d | dut pass %0d urgency %0d | model pass %0d urgency %0d balance %0.4f waited %0d",
               entry.cycle, klass, cfg_text(entry.cfg), entry.waiting, entry.spend, entry.bytes,
               entry.dut_pass, entry.dut_urgency, entry.model_pass, entry.model_urgency,
               real'(entry.model_balance) / 16.0, entry.model_waited);
    end
  endfunction

  // Clear the models and trackers for a new start after reset
  function automatic void restart_models();
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      model[klass] = model_reset(cfg[klass]);
      window_active[klass] = 1'b0;
      window_settle[klass] = SETTLE_CYCLES;
      window_cfg[klass] = cfg[klass];
    end
  endfunction

  // Compare the outputs of one class with the model
  function automatic void compare_class(int unsigned klass, bit waiting);
    bucket_model_t expected = model[klass];
    bit urgency_ok;
    if (!waiting) return;

    // The first cycle after reset shows flop reset values, and settings kept
    // through reset may not have reached them yet, so urgency 0 is accepted there.
    urgency_ok = reg_ni_urgency[klass] == expected.urgency ||
        (first_cycle && reg_ni_urgency[klass] == 2'd0);
    if (reg_ni_pass[klass] == expected.pass && urgency_ok) return;

    mismatch_cycles[klass]++;
    report_error($sformatf(
                 "class %0d, %0d cycles after reset, %s: pass expected %0d observed %0d, urgency expected %0d observed %0d (model balance %0.4f bytes, waited %0d)",
                 klass, cycles_since_reset, cfg_text(cfg[klass]), expected.pass,
                 reg_ni_pass[klass], expected.urgency, reg_ni_urgency[klass],
                 real'(expected.balance) / 16.0, expected.waited));

    // Show the cycles that led to the first mismatch of a class
    if (!model_failed[klass]) dump_trace(klass);
    model_failed[klass] = 1'b1;
  endfunction

  // Check the injected bytes of every window against DEPTH + RATE * W / 16 + 128
  function automatic void track_window(int unsigned klass, bit spend, int unsigned bytes);
    longint value;
    longint excess;
    bucket_cfg_t bucket = cfg[klass];
    if (bucket != window_cfg[klass]) begin
      window_cfg[klass] = bucket;
      window_settle[klass] = SETTLE_CYCLES;
      window_active[klass] = 1'b0;
    end
    if (window_settle[klass] != 0) begin
      window_settle[klass]--;
      return;
    end
    if (!bucket.enable || bucket.mode == REG_MODE_SOFT) return;

    if (!window_active[klass]) begin
      window_active[klass] = 1'b1;
      window_sum[klass] = 0;
      window_length[klass] = 0;
      window_low[klass] = 0;
    end
    value = 16 * window_sum[klass] - longint'(bucket.rate) * window_length[klass];
    if (value < window_low[klass]) window_low[klass] = value;
    if (spend) window_sum[klass] += bytes;
    window_length[klass]++;
    value = 16 * window_sum[klass] - longint'(bucket.rate) * window_length[klass];
    excess = value - window_low[klass] - 16 * longint'(bucket.depth);
    if (excess > window_worst[klass]) window_worst[klass] = excess;
    if (excess > 16 * longint'(MAX_PACKET_BYTES)) begin
      report_error($sformatf(
                   "class %0d, %s: a window injected %0.4f bytes beyond DEPTH + RATE * W / 16, above the 128 allowed",
                   klass, cfg_text(bucket), real'(excess) / 16.0));
    end
  endfunction

  // Write at most one register word per cycle toward the requested settings,
  // because the register map gives RATE, DEPTH and CTRL of each class their own
  // word and the register block changes one word per APB write.
  function automatic void apply_write();
    int unsigned pending[$];
    int unsigned pick;
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      if (cfg[klass].rate != cfg_target[klass].rate) pending.push_back(3 * klass);
      if (cfg[klass].depth != cfg_target[klass].depth) pending.push_back(3 * klass + 1);
      if (cfg[klass].enable != cfg_target[klass].enable || cfg[klass].mode != cfg_target[klass].mode ||
          cfg[klass].escalate != cfg_target[klass].escalate) begin
        pending.push_back(3 * klass + 2);
      end
    end
    if (pending.size() == 0) return;
    pick = pending[$urandom_range(0, pending.size() - 1)];
    case (pick % 3)
      0: cfg[pick/3].rate = cfg_target[pick/3].rate;
      1: cfg[pick/3].depth = cfg_target[pick/3].depth;
      default: begin
        cfg[pick/3].enable = cfg_target[pick/3].enable;
        cfg[pick/3].mode = cfg_target[pick/3].mode;
        cfg[pick/3].escalate = cfg_target[pick/3].escalate;
      end
    endcase
  endfunction

  // One network cycle, run at the falling edge
  function automatic void process_cycle();
    bit wait_now[NUM_CLASSES];
    bit spend_now[NUM_CLASSES];
    int unsigned bytes_now[NUM_CLASSES];
    apply_write();

    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      bucket_model_t expected = model[klass];

      // Drop or offer the head packet
      if (has_packet[klass] && drop_permille[klass] != 0 &&
          $urandom_range(0, 999) < drop_permille[klass]) begin
        has_packet[klass] = 1'b0;
      end else if (!has_packet[klass] && $urandom_range(0, 99) < offer_pct[klass]) begin
        has_packet[klass] = 1'b1;
        packet_bytes[klass] = pick_bytes(klass);
        packet_since[klass] = cycle;
      end
      wait_now[klass] = has_packet[klass];
      spend_now[klass] = has_packet[klass] && reg_ni_pass[klass] &&
          $urandom_range(0, 99) < take_pct[klass];
      bytes_now[klass] = packet_bytes[klass];

      // Compare and collect coverage
      compare_class(klass, wait_now[klass]);
      if (wait_now[klass]) begin
        urgency_seen[klass][reg_ni_urgency[klass]]++;
        if (!reg_ni_pass[klass]) held_cycles[klass]++;
        if (cfg[klass].enable && cfg[klass].escalate != 0 &&
            expected.waited > int'(cfg[klass].escalate)) begin
          escalated_seen[klass]++;
          if (expected.balance < 8 * longint'(cfg[klass].depth)) escalated_low_seen[klass]++;
        end
      end
      if (spend_now[klass]) begin
        bytes_total[klass] += bytes_now[klass];
        packets_total[klass]++;
        if (cycle - packet_since[klass] > longest_wait[klass]) begin
          longest_wait[klass] = cycle - packet_since[klass];
        end
        if (first_cycle) first_cycle_spends++;
        if (cfg[klass].enable && !expected.enable_q) enable_edge_spends++;
      end
      track_window(klass, spend_now[klass], bytes_now[klass]);

      trace[klass][cycle%TRACE_DEPTH] = '{
          cycle: cycle,
          cfg: cfg[klass],
          waiting: wait_now[klass],
          spend: spend_now[klass],
          bytes: bytes_now[klass],
          dut_pass: reg_ni_pass[klass],
          dut_urgency: reg_ni_urgency[klass],
          model_pass: expected.pass,
          model_urgency: expected.urgency,
          model_balance: expected.balance,
          model_waited: expected.waited
      };

      if (trace_all) begin
        $display("TRACE cycle %0d class %0d: %s wait %0d spend %0d bytes %0d | dut pass %0d urgency %0d | model pass %0d urgency %0d balance %0.4f waited %0d",
                 cycle, klass, cfg_text(cfg[klass]), wait_now[klass], spend_now[klass],
                 bytes_now[klass], reg_ni_pass[klass], reg_ni_urgency[klass], expected.pass,
                 expected.urgency, real'(expected.balance) / 16.0, expected.waited);
      end

      // Advance the model
      model[klass] = model_step(model[klass], cfg[klass], wait_now[klass], spend_now[klass],
                                bytes_now[klass]);
      if (model[klass].floored) floor_hits[klass]++;

      // Drive the inputs, with junk byte counts outside spends
      ni_reg_wait[klass] = wait_now[klass];
      ni_reg_spend[klass] = spend_now[klass];
      ni_reg_bytes[klass] = spend_now[klass] ? BYTES_W'(bytes_now[klass]) : BYTES_W'($urandom);
      if (spend_now[klass]) has_packet[klass] = 1'b0;
    end

    first_cycle = 1'b0;
    cycle++;
    cycles_since_reset++;
  endfunction

  // Cycles are processed at the falling edge and cases act at the rising edge,
  // so a case never races the comparison. Keeping one call site of the cycle
  // also keeps the Verilator build small.
  always @(negedge clk_noc) begin
    if (in_reset) begin
      if (reset_left != 0) reset_left--;
      if (reset_left == 0) begin
        rst_noc_n = 1'b1;
        resets_done++;
        cycles_since_reset = 0;
        restart_models();
        first_cycle = 1'b1;
        process_cycle();
        in_reset = 1'b0;
      end
    end else begin
      process_cycle();
    end
  end

  task automatic run(longint cycles);
    repeat (cycles) @(posedge clk_noc);
  endtask

  // Assert reset at a random point of a cycle and release it at a falling edge,
  // which starts the first cycle after reset. Settings follow the register
  // block to its reset values unless they are kept.
  task automatic apply_reset(int unsigned length, bit keep_cfg, int unsigned reconfig_delay);
    bucket_cfg_t [NUM_CLASSES-1:0] saved = cfg_target;
    @(posedge clk_noc);
    #($urandom_range(0, 1) ? $urandom_range(1, 4) : $urandom_range(6, 9));
    rst_noc_n = 1'b0;
    reset_left = length;
    in_reset = 1'b1;
    if (!keep_cfg) begin
      cfg = '0;
      cfg_target = reconfig_delay == 0 ? saved : '0;
    end
    ni_reg_wait = '0;
    ni_reg_spend = '0;
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) has_packet[klass] = 1'b0;
    wait (!in_reset);
    if (!keep_cfg && reconfig_delay != 0) begin
      run(reconfig_delay);
      cfg_target = saved;
    end
  endtask

  function automatic bucket_cfg_t make_cfg(bit enable, reg_mode_e mode, int unsigned rate,
                                           int unsigned depth, int unsigned escalate);
    bucket_cfg_t bucket;
    bucket.enable = enable;
    bucket.mode = mode;
    bucket.rate = RATE_W'(rate);
    bucket.depth = DEPTH_W'(depth);
    bucket.escalate = ESCALATE_W'(escalate);
    return bucket;
  endfunction

  function automatic int unsigned random_rate();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return (1 << RATE_W) - 1;
      2: return $urandom_range(1, 16);
      3: return $urandom_range(16, 512);
      4: return $urandom_range(512, 4096);
      default: return $urandom_range(0, (1 << RATE_W) - 1);
    endcase
  endfunction

  function automatic int unsigned random_depth();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return (1 << DEPTH_W) - 1;
      2: return $urandom_range(1, 127);
      3: return $urandom_range(128, 1024);
      4: return $urandom_range(1024, 16384);
      default: return $urandom_range(0, (1 << DEPTH_W) - 1);
    endcase
  endfunction

  function automatic int unsigned random_escalate();
    case ($urandom_range(0, 4))
      0: return 0;
      1, 2: return $urandom_range(1, 8);
      3: return $urandom_range(9, 200);
      default: return $urandom_range(0, (1 << ESCALATE_W) - 1);
    endcase
  endfunction

  function automatic bucket_cfg_t random_cfg(bit enable);
    return make_cfg(enable, reg_mode_e'($urandom_range(0, 1)), random_rate(), random_depth(),
                    random_escalate());
  endfunction

  function automatic void set_traffic(int unsigned klass, int unsigned offer, int unsigned take,
                                      int unsigned bytes);
    offer_pct[klass] = offer;
    take_pct[klass] = take;
    fixed_bytes[klass] = bytes;
  endfunction

  function automatic void random_traffic(int unsigned klass);
    set_traffic(klass, $urandom_range(5, 100),
                $urandom_range(0, 2) == 0 ? $urandom_range(1, 10) : $urandom_range(10, 100),
                $urandom_range(0, 3) == 0 ? MAX_PACKET_BYTES : 0);
  endfunction

  function automatic void require(bit condition, string message);
    if (!condition) report_error(message);
  endfunction

  task automatic settle();
    while (cfg != cfg_target) run(1);
  endtask

  // Start both buckets the way software does: traffic idle, RATE and DEPTH
  // written while disabled, then ENABLE, so each bucket starts full
  task automatic start_buckets(bucket_cfg_t lat_cfg, bucket_cfg_t bulk_cfg);
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) set_traffic(klass, 0, 100, 0);
    cfg_target[0] = lat_cfg;
    cfg_target[1] = bulk_cfg;
    cfg_target[0].enable = 1'b0;
    cfg_target[1].enable = 1'b0;
    run(4);
    settle();
    cfg_target[0].enable = lat_cfg.enable;
    cfg_target[1].enable = bulk_cfg.enable;
    settle();
  endtask

  // Check the long-run byte rate of a saturated limit-mode class
  task automatic check_rate(int unsigned klass, longint cycles, real expected_per_cycle,
                            string label);
    longint bytes_before = bytes_total[klass];
    real achieved;
    run(cycles);
    achieved = real'(bytes_total[klass] - bytes_before) / real'(cycles);
    $display("FIGURE qos_%s %s: %0.3f bytes per cycle, configured %0.3f", case_name, label,
             achieved, expected_per_cycle);
    require(achieved >= 0.99 * expected_per_cycle, $sformatf(
            "class %0d, %s: %0.3f bytes per cycle, below the configured %0.3f", klass,
            label, achieved, expected_per_cycle));
  endtask

  // Cases

  task automatic case_rate_zero();
    longint sent_before;
    longint bulk_before;
    int unsigned depth = $urandom_range(200, 2000);
    $display("qos_%s: draining both buckets at rate 0", case_name);
    start_buckets(make_cfg(1'b1, REG_MODE_LIMIT, 0, depth, 0),
                  make_cfg(1'b1, REG_MODE_LIMIT, 0, 0, 0));
    sent_before = bytes_total[0];
    bulk_before = bytes_total[1];
    set_traffic(0, 100, 100, 0);
    set_traffic(1, 100, 100, 0);
    run(1000);
    sent_before = bytes_total[0] - sent_before;
    bulk_before = bytes_total[1] - bulk_before;
    require(sent_before > depth && sent_before <= depth + MAX_PACKET_BYTES, $sformatf(
            "class 0 sent %0d bytes at rate 0 from a full bucket of %0d", sent_before, depth));
    require(bulk_before > 0 && bulk_before <= MAX_PACKET_BYTES, $sformatf(
            "class 1 sent %0d bytes at rate 0 with depth 0", bulk_before));

    $display("qos_%s: both classes stay held", case_name);
    sent_before = bytes_total[0] + bytes_total[1];
    run(3000);
    require(bytes_total[0] + bytes_total[1] == sent_before, "a class sent at rate 0 below zero");

    $display("qos_%s: raising the rate releases class 0 only", case_name);
    cfg_target[0].rate = RATE_W'($urandom_range(16, 400));
    sent_before = bytes_total[1];
    run(3000);
    require(bytes_total[1] == sent_before, "class 1 sent while class 0 was raised");
    require(packets_total[0] > 20, "class 0 did not resume after the rate was raised");

    $display("qos_%s: soft mode and disable release a held bucket", case_name);
    cfg_target[0].rate = '0;
    run(1500);
    sent_before = bytes_total[0];
    run(500);
    require(bytes_total[0] == sent_before, "class 0 not held again at rate 0");
    cfg_target[0].mode = REG_MODE_SOFT;
    cfg_target[1].enable = 1'b0;
    sent_before = bytes_total[0] + bytes_total[1];
    run(1000);
    require(bytes_total[0] + bytes_total[1] > sent_before + 20 * MAX_PACKET_BYTES,
            "soft mode or disable did not release the held buckets");

    $display("qos_%s: random traffic at rate 0", case_name);
    for (int round = 0; round < 10; round++) begin
      for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
        cfg_target[klass] = make_cfg(1'b1, reg_mode_e'($urandom_range(0, 1)), 0, random_depth(),
                                   random_escalate());
        random_traffic(klass);
      end
      run(1000);
    end
    require(held_cycles[0] > 0 && held_cycles[1] > 0, "no class was ever held");
  endtask

  task automatic case_rate_max();
    localparam int unsigned RATE_MAX = (1 << RATE_W) - 1;
    $display("qos_%s: maximum rate with depth 0 and random depths", case_name);
    start_buckets(make_cfg(1'b1, REG_MODE_LIMIT, RATE_MAX, 0, 0),
                  make_cfg(1'b1, REG_MODE_LIMIT, RATE_MAX, $urandom_range(0, 127), 0));
    held_cycles[0] = 0;
    held_cycles[1] = 0;
    set_traffic(0, 100, 100, MAX_PACKET_BYTES);
    set_traffic(1, 100, 100, 0);
    check_rate(0, 4000, real'(MAX_PACKET_BYTES), "maximum rate, depth 0, 128-byte packets");
    require(held_cycles[0] == 0 && held_cycles[1] == 0,
            "a class was held at the maximum rate, above the largest packet per cycle");

    $display("qos_%s: maximum rate with escalation and backpressure", case_name);
    for (int round = 0; round < 10; round++) begin
      for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
        cfg_target[klass] = make_cfg(1'b1, reg_mode_e'($urandom_range(0, 1)), RATE_MAX,
                                   random_depth(), random_escalate());
        random_traffic(klass);
      end
      run(2000);
    end
    require(held_cycles[0] == 0 && held_cycles[1] == 0, "a class was held at the maximum rate");
    require(urgency_seen[0][2] + urgency_seen[1][2] > 0, "urgency 2 never seen at full balance");
  endtask

  task automatic case_depth_zero();
    $display("qos_%s: depth 0 keeps the configured rate", case_name);
    start_buckets(make_cfg(1'b1, REG_MODE_LIMIT, 256, 0, 0),
                  make_cfg(1'b1, REG_MODE_LIMIT, $urandom_range(16, 2048), 0, 0));
    set_traffic(0, 100, 100, MAX_PACKET_BYTES);
    set_traffic(1, 100, 100, 0);
    check_rate(0, 8000, 16.0, "depth 0, rate 256, 128-byte packets");
    cfg_target[0].rate = RATE_W'(2048);
    check_rate(0, 4000, 128.0, "depth 0, rate 2048, 128-byte packets");
    cfg_target[0].rate = RATE_W'(64);
    check_rate(0, 16000, 4.0, "depth 0, rate 64, 128-byte packets");

    $display("qos_%s: depth 0 in both modes with random traffic", case_name);
    for (int round = 0; round < 16; round++) begin
      for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
        cfg_target[klass] = make_cfg(1'b1, reg_mode_e'($urandom_range(0, 1)), random_rate(), 0,
                                   random_escalate());
        random_traffic(klass);
      end
      run(1500);
    end
    require(held_cycles[0] + held_cycles[1] > 0, "depth 0 never held a packet");
    require(urgency_seen[0][0] + urgency_seen[1][0] > 0, "soft mode below zero never seen");
    require(urgency_seen[0][1] + urgency_seen[1][1] > 0, "urgency 1 never seen");
    require(urgency_seen[0][2] + urgency_seen[1][2] > 0, "urgency 2 never seen");
  endtask

  task automatic case_depth_max();
    localparam int unsigned DEPTH_MAX = (1 << DEPTH_W) - 1;
    longint sent_before;
    $display("qos_%s: draining the deepest bucket through DEPTH/2", case_name);
    start_buckets(make_cfg(1'b1, REG_MODE_LIMIT, 16, DEPTH_MAX, 0),
                  make_cfg(1'b1, REG_MODE_LIMIT, (1 << RATE_W) - 1, DEPTH_MAX, 0));
    held_cycles[0] = 0;
    held_cycles[1] = 0;
    set_traffic(0, 100, 100, MAX_PACKET_BYTES);
    set_traffic(1, 100, 100, 0);
    run(4000);
    require(held_cycles[0] == 0, "class 0 held with a deep, full bucket");
    run(6000);
    require(urgency_seen[0][1] > 0, "class 0 never fell below DEPTH/2");
    require(held_cycles[0] > 0, "class 0 never drained the deepest bucket");
    require(held_cycles[1] == 0, "class 1 held at the maximum rate and depth");
    sent_before = bytes_total[0];

    $display("qos_%s: lowering and raising the maximum depth while enabled", case_name);
    cfg_target[0].rate = RATE_W'(4096);
    run(6000);
    cfg_target[0].depth = DEPTH_W'($urandom_range(100, 1000));
    run(500);
    cfg_target[0].depth = DEPTH_W'(DEPTH_MAX);
    run(2000);
    cfg_target[1].depth = DEPTH_W'($urandom_range(0, 300));
    run(200);
    cfg_target[1].depth = DEPTH_W'(DEPTH_MAX);
    run(200);
    require(bytes_total[0] > sent_before, "class 0 never resumed");

    $display("qos_%s: deep buckets in both modes with random traffic", case_name);
    for (int round = 0; round < 10; round++) begin
      for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
        cfg_target[klass] = make_cfg(1'b1, reg_mode_e'($urandom_range(0, 1)), random_rate(),
                                   DEPTH_MAX - $urandom_range(0, 1), random_escalate());
        random_traffic(klass);
      end
      run(2000);
    end
  endtask

  task automatic case_big_packet();
    int unsigned rate;
    $display("qos_%s: packets larger than the depth", case_name);
    for (int round = 0; round < 12; round++) begin
      rate = $urandom_range(16, 200);
      cfg_target[0] = make_cfg(1'b1, REG_MODE_LIMIT, rate, $urandom_range(0, 127), 0);
      cfg_target[1] = make_cfg(1'b1, reg_mode_e'($urandom_range(0, 1)), random_rate(),
                             $urandom_range(0, 127), random_escalate());
      set_traffic(0, 100, 100, MAX_PACKET_BYTES);
      random_traffic(1);
      fixed_bytes[1] = MAX_PACKET_BYTES;
      run(20);
      longest_wait[0] = 0;
      packet_since[0] = cycle;
      run(3000);

      // A 128-byte spend from zero recovers in 2048 / RATE cycles
      require(longest_wait[0] <= (16 * MAX_PACKET_BYTES + rate - 1) / rate + 2, $sformatf(
              "class 0 packet waited %0d cycles at rate %0d, depth %0d", longest_wait[0], rate,
              cfg_target[0].depth));
      require(packets_total[0] > 0, "class 0 never sent a packet larger than its depth");
    end
    require(held_cycles[0] > 0, "class 0 was never held");

    $display("qos_%s: soft mode recovers from the balance floor", case_name);
    for (int round = 0; round < 12; round++) begin
      longint floor_before;
      int unsigned recovery;
      int unsigned below_zero;
      rate = $urandom_range(16, 400);
      recovery = (16 * MAX_PACKET_BYTES + rate - 1) / rate;
      set_traffic(0, 0, 100, 0);
      set_traffic(1, 0, 100, 0);
      cfg_target[1] = make_cfg(1'b1, REG_MODE_SOFT, rate, $urandom_range(0, 600), 0);
      settle();

      // Spend 128 bytes every cycle, far above the refill
      floor_before = floor_hits[1];
      set_traffic(1, 100, 100, MAX_PACKET_BYTES);
      run($urandom_range(30, 200));
      require(floor_hits[1] > floor_before, $sformatf(
              "class 1 never reached the balance floor at rate %0d", rate));

      // Hold one packet untaken and count its cycles at urgency 0
      set_traffic(1, 100, 0, MAX_PACKET_BYTES);
      below_zero = 0;
      run(1);
      while (trace[1][(cycle - 1) % TRACE_DEPTH].dut_urgency == 2'd0 &&
             below_zero <= 4 * recovery) begin
        below_zero++;
        run(1);
      end

      // The balance climbs from -128 bytes to zero in 2048 / RATE cycles
      $display("qos_%s: rate %0d, urgency 0 for %0d cycles after the floor", case_name, rate,
               below_zero);
      require(below_zero == recovery, $sformatf(
              "class 1 carried urgency 0 for %0d cycles after the floor at rate %0d, expected %0d",
              below_zero, rate, recovery));
    end
  endtask

  task automatic case_rewrite();
    longint end_cycle;
    $display("qos_%s: settings and mode rewritten in mid-traffic", case_name);
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      cfg_target[klass] = random_cfg(1'b1);
      random_traffic(klass);
    end
    end_cycle = cycle + 40000;
    while (cycle < end_cycle) begin
      int unsigned klass = $urandom_range(0, NUM_CLASSES - 1);
      case ($urandom_range(0, 5))
        0: cfg_target[klass].rate = RATE_W'(random_rate());
        1: cfg_target[klass].depth = DEPTH_W'(random_depth());
        2: cfg_target[klass].mode = reg_mode_e'(~cfg_target[klass].mode);
        3: cfg_target[klass].escalate = ESCALATE_W'(random_escalate());
        4: random_traffic(klass);
        default: cfg_target[klass] = random_cfg(1'b1);
      endcase
      run($urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : $urandom_range(20, 1500));
    end
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      require(held_cycles[klass] > 0, $sformatf("class %0d never held", klass));
      for (int urgency = 0; urgency < 4; urgency++) begin
        require(urgency_seen[klass][urgency] > 0, $sformatf(
                "class %0d never carried urgency %0d", klass, urgency));
      end
    end
  endtask

  task automatic case_enable();
    longint end_cycle;
    $display("qos_%s: enable toggled in mid-traffic", case_name);
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      cfg_target[klass] = random_cfg(1'b1);
      set_traffic(klass, 100, $urandom_range(50, 100), 0);
    end
    end_cycle = cycle + 30000;
    while (cycle < end_cycle) begin
      int unsigned klass = $urandom_range(0, NUM_CLASSES - 1);
      case ($urandom_range(0, 4))
        0: cfg_target[klass] = random_cfg(~cfg_target[klass].enable);
        1: cfg_target[klass].rate = RATE_W'($urandom_range(0, 300));
        2: random_traffic(klass);
        default: cfg_target[klass].enable = ~cfg_target[klass].enable;
      endcase
      run($urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : $urandom_range(10, 800));
    end
    require(enable_edge_spends > 0, "no spend in the cycle that enabled a bucket");
    require(held_cycles[0] + held_cycles[1] > 0, "no class was ever held");
    require(urgency_seen[0][0] + urgency_seen[1][0] > 0, "urgency 0 never seen");
  endtask

  task automatic case_escalate();
    longint escalations_before;
    $display("qos_%s: escalation under mesh backpressure", case_name);
    start_buckets(make_cfg(1'b1, REG_MODE_SOFT, 400, 2000, 5),
                  make_cfg(1'b1, REG_MODE_LIMIT, 20, 200, 3));
    set_traffic(0, 100, 10, 0);
    set_traffic(1, 100, 100, MAX_PACKET_BYTES);
    run(5000);
    require(escalated_seen[0] > 0, "class 0 never escalated under backpressure");
    require(urgency_seen[1][3] == 0, "class 1 reached urgency 3 while held only by its own bucket");

    $display("qos_%s: escalation turned off and on during a wait", case_name);
    set_traffic(0, 100, 0, 0);
    cfg_target[0].escalate = ESCALATE_W'(10);
    run(40);
    cfg_target[0].escalate = '0;
    run(30);
    cfg_target[0].escalate = ESCALATE_W'(20);
    run(30);
    cfg_target[0].escalate = ESCALATE_W'(200);
    run(300);

    $display("qos_%s: the largest escalation time", case_name);
    cfg_target[0].escalate = ESCALATE_W'((1 << ESCALATE_W) - 1);
    set_traffic(0, 100, 100, 0);
    run(5);
    set_traffic(0, 100, 0, 0);
    escalations_before = escalated_seen[0];
    run(4090);
    require(escalated_seen[0] == escalations_before, "class 0 escalated before the largest escalation time");
    run(20);
    require(escalated_seen[0] > escalations_before, "class 0 never escalated at the largest escalation time");

    $display("qos_%s: escalation in limit mode with random backpressure", case_name);
    for (int round = 0; round < 20; round++) begin
      for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
        cfg_target[klass] = make_cfg(1'b1, reg_mode_e'($urandom_range(0, 1)), random_rate(),
                                   random_depth(), $urandom_range(0, 40));
        set_traffic(klass, $urandom_range(20, 100), $urandom_range(2, 60), 0);
        drop_permille[klass] = $urandom_range(0, 1) ? 0 : 5;
      end
      run(1500);
    end
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      require(urgency_seen[klass][3] > 0, $sformatf("class %0d never reached urgency 3", klass));
      require(escalated_low_seen[klass] > 0, $sformatf(
              "class %0d never escalated below DEPTH/2", klass));
    end
  endtask

  task automatic case_classes();
    longint end_cycle;
    $display("qos_%s: class 0 churns while class 1 runs steady", case_name);
    cfg_target[1] = make_cfg(1'b1, REG_MODE_LIMIT, $urandom_range(100, 600), $urandom_range(64, 600),
                           $urandom_range(2, 20));
    set_traffic(1, 60, 70, 0);
    cfg_target[0] = random_cfg(1'b1);
    random_traffic(0);
    drop_permille[0] = 10;
    end_cycle = cycle + 30000;
    while (cycle < end_cycle) begin
      case ($urandom_range(0, 3))
        0: cfg_target[0] = random_cfg($urandom_range(0, 3) != 0);
        1: cfg_target[0].enable = ~cfg_target[0].enable;
        2: random_traffic(0);
        default: cfg_target[0].mode = reg_mode_e'(~cfg_target[0].mode);
      endcase
      run($urandom_range(1, 100));
    end
    require(held_cycles[1] > 0 && urgency_seen[1][1] > 0 && urgency_seen[1][2] > 0,
            "class 1 never covered hold and both urgency levels");
    require(!model_failed[1], "class 1 departed from its model while class 0 churned");

    $display("qos_%s: class 1 churns while class 0 runs steady", case_name);
    cfg_target[0] = make_cfg(1'b1, REG_MODE_SOFT, $urandom_range(16, 100), $urandom_range(64, 600),
                           $urandom_range(2, 20));
    set_traffic(0, 60, 70, 0);
    drop_permille[0] = 0;
    random_traffic(1);
    drop_permille[1] = 10;
    end_cycle = cycle + 30000;
    while (cycle < end_cycle) begin
      case ($urandom_range(0, 3))
        0: cfg_target[1] = random_cfg($urandom_range(0, 3) != 0);
        1: cfg_target[1].enable = ~cfg_target[1].enable;
        2: random_traffic(1);
        default: cfg_target[1].mode = reg_mode_e'(~cfg_target[1].mode);
      endcase
      run($urandom_range(1, 100));
    end
    require(urgency_seen[0][0] > 0, "class 0 never went below zero in soft mode");
    require(floor_hits[0] > 0, "class 0 never reached the balance floor in soft mode");
  endtask

  task automatic case_reset();
    longint end_cycle;
    $display("qos_%s: resets in mid-traffic", case_name);
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      cfg_target[klass] = random_cfg(1'b1);
      set_traffic(klass, 100, $urandom_range(30, 100), 0);
    end
    end_cycle = cycle + 30000;
    while (cycle < end_cycle) begin
      run($urandom_range(0, 1) ? $urandom_range(1, 20) : $urandom_range(100, 2000));
      for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
        if ($urandom_range(0, 1)) cfg_target[klass] = random_cfg(1'b1);
      end
      apply_reset($urandom_range(1, 4), 1'b0, $urandom_range(0, 3));
    end
    require(resets_done >= 10, "too few resets");
    require(first_cycle_spends > 0, "no spend in the first cycle after a reset");
  endtask

  task automatic case_first_cycle();
    $display("qos_%s: a held bucket is full again in the first cycle after reset", case_name);
    for (int round = 0; round < 20; round++) begin
      bit keep_cfg = round % 2 == 0;
      cfg_target[0] = make_cfg(1'b1, REG_MODE_LIMIT, 0, $urandom_range(0, 300), 0);
      cfg_target[1] = make_cfg(1'b1, REG_MODE_SOFT, 0, $urandom_range(0, 300), $urandom_range(0, 4));
      set_traffic(0, 100, 100, 0);
      set_traffic(1, 100, 100, 0);
      run(200);
      require(held_cycles[0] > 0, "class 0 not drained before the reset");

      // Offer and take both classes in the first cycle
      apply_reset($urandom_range(1, 3), keep_cfg, 0);
      require(trace[0][(cycle - 1) % TRACE_DEPTH].dut_pass &&
              trace[0][(cycle - 1) % TRACE_DEPTH].spend,
              $sformatf("class 0 did not pass in the first cycle after reset (settings %s)",
                        keep_cfg ? "kept" : "reset"));
      require(trace[1][(cycle - 1) % TRACE_DEPTH].dut_pass,
              "class 1 did not pass in the first cycle after reset");
      run($urandom_range(1, 50));
    end
    require(first_cycle_spends >= 40, "missing spends in the first cycle after reset");
  endtask

  task automatic case_random();
    longint end_cycle;
    $display("qos_%s: random settings, enables, drops and resets", case_name);
    end_cycle = cycle + 80000;
    while (cycle < end_cycle) begin
      int unsigned klass = $urandom_range(0, NUM_CLASSES - 1);
      case ($urandom_range(0, 9))
        0, 1: cfg_target[klass] = random_cfg($urandom_range(0, 4) != 0);
        2: cfg_target[klass].enable = ~cfg_target[klass].enable;
        3: cfg_target[klass].mode = reg_mode_e'(~cfg_target[klass].mode);
        4: cfg_target[klass].rate = RATE_W'(random_rate());
        5: cfg_target[klass].depth = DEPTH_W'(random_depth());
        6: drop_permille[klass] = $urandom_range(0, 2) == 0 ? 20 : 0;
        7: begin
          if ($urandom_range(0, 3) == 0) apply_reset($urandom_range(1, 3), 1'b0, $urandom_range(0, 2));
        end
        default: random_traffic(klass);
      endcase
      run($urandom_range(0, 2) == 0 ? $urandom_range(1, 5) : $urandom_range(50, 1500));
    end
    require(held_cycles[0] + held_cycles[1] > 0, "no class was ever held");
    for (int urgency = 0; urgency < 4; urgency++) begin
      require(urgency_seen[0][urgency] + urgency_seen[1][urgency] > 0, $sformatf(
              "no class carried urgency %0d", urgency));
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    trace_all = $test$plusargs("trace");
    $display("qos_%s: starting", case_name);

    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      has_packet[klass] = 1'b0;
      packet_bytes[klass] = 0;
      packet_since[klass] = 0;
      set_traffic(klass, 50, 50, 0);
      drop_permille[klass] = 0;
      model_failed[klass] = 1'b0;
      mismatch_cycles[klass] = 0;
      floor_hits[klass] = 0;
      window_worst[klass] = 0;
      bytes_total[klass] = 0;
      packets_total[klass] = 0;
      held_cycles[klass] = 0;
      escalated_seen[klass] = 0;
      escalated_low_seen[klass] = 0;
      longest_wait[klass] = 0;
      for (int urgency = 0; urgency < 4; urgency++) urgency_seen[klass][urgency] = 0;
      for (int unsigned age = 0; age < TRACE_DEPTH; age++) trace[klass][age].cycle = -1;
    end

    // Start from reset with the register block's reset values
    rst_noc_n = 1'b0;
    reset_left = 4;
    in_reset = 1'b1;
    wait (!in_reset);

    case (case_name)
      "rate_zero": case_rate_zero();
      "rate_max": case_rate_max();
      "depth_zero": case_depth_zero();
      "depth_max": case_depth_max();
      "big_packet": case_big_packet();
      "rewrite": case_rewrite();
      "enable": case_enable();
      "escalate": case_escalate();
      "classes": case_classes();
      "reset": case_reset();
      "first_cycle": case_first_cycle();
      "random": case_random();
      default: report_error($sformatf("unknown case %s", case_name));
    endcase

    // Summarize each class
    for (int unsigned klass = 0; klass < NUM_CLASSES; klass++) begin
      $display("qos_%s: class %0d sent %0d packets, %0d bytes, held %0d cycles, urgency 0/1/2/3 on %0d/%0d/%0d/%0d waiting cycles",
               case_name, klass, packets_total[klass], bytes_total[klass], held_cycles[klass],
               urgency_seen[klass][0], urgency_seen[klass][1], urgency_seen[klass][2],
               urgency_seen[klass][3]);
      $display("qos_%s: class %0d largest window excess over DEPTH + RATE * W / 16 is %0.4f bytes",
               case_name, klass, real'(window_worst[klass]) / 16.0);
      $display("qos_%s: class %0d reached the balance floor in %0d cycles, departed from the model in %0d",
               case_name, klass, floor_hits[klass], mismatch_cycles[klass]);
    end

    require(packets_total[0] + packets_total[1] > 0, "no packet was sent");
    if (errors == 0) $display("PASS qos_%s", case_name);
    else $display("FAIL qos_%s", case_name);
    $finish;
  end

endmodule
