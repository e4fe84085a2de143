// Asynchronous FIFO testbench

`timescale 1ps / 1ps

module tb_async_fifo;

  localparam int unsigned DEPTH = 8;
  localparam int unsigned SEQ_W = 24;
  localparam int unsigned MAX_ITEMS = 1 << 18;
  // The peer blocks after its sync, filter and phase flops, plus one cycle for a
  // reset edge that lands on its clock edge
  localparam int unsigned BLOCK_CYCLES = 5;

  typedef logic [2*SEQ_W-1:0] item_t;

  // Clocks and resets
  logic push_clk = 1'b0;
  logic pop_clk = 1'b0;
  logic push_rst_raw_n = 1'b1;
  logic pop_rst_raw_n = 1'b1;
  logic push_rst_n;
  logic pop_rst_n;
  int unsigned push_half = 1111;
  int unsigned pop_half = 1667;

  always begin
    #(push_half) push_clk = ~push_clk;
  end

  always begin
    #(pop_half) pop_clk = ~pop_clk;
  end

  wp_rst_sync u_push_rst_sync (
      .clk(push_clk),
      .rst_async_n(push_rst_raw_n),
      .rst_sync_n(push_rst_n)
  );

  wp_rst_sync u_pop_rst_sync (
      .clk(pop_clk),
      .rst_async_n(pop_rst_raw_n),
      .rst_sync_n(pop_rst_n)
  );

  // Device under test
  logic  push_valid = 1'b0;
  logic  push_ready;
  item_t push_data = '0;
  logic  push_running;
  logic  pop_valid;
  logic  pop_ready = 1'b0;
  item_t pop_data;
  logic  pop_running;

  wp_async_fifo #(
      .data_t(item_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .push_clk(push_clk),
      .push_rst_n(push_rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .push_running(push_running),
      .pop_clk(pop_clk),
      .pop_rst_n(pop_rst_n),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .pop_running(pop_running)
  );

  // Reference model state, one record per pushed item
  int unsigned push_falls = 0;
  int unsigned pop_falls = 0;
  int unsigned item_push_falls[MAX_ITEMS];
  int unsigned item_pop_falls[MAX_ITEMS];
  bit item_doomed[MAX_ITEMS];
  int unsigned next_seq = 1;
  int unsigned last_popped = 0;
  int unsigned pushed_count = 0;
  int unsigned popped_count = 0;
  int unsigned errors = 0;
  int unsigned case_errors = 0;
  int unsigned push_rises = 0;
  int unsigned pop_resets = 0;
  int unsigned item_pop_resets[MAX_ITEMS];
  int unsigned push_rises_at_pop_fall = 0;
  bit push_raw_prev = 1'b1;
  bit pop_raw_prev = 1'b1;
  int unsigned push_left = 0;
  int unsigned push_stall = 0;
  int unsigned pop_stall = 0;
  bit pop_enable = 1'b0;
  int unsigned first_seq_after_reset = 0;
  bit watch_first = 1'b0;
  bit first_seen = 1'b0;
  int unsigned first_popped = 0;
  int unsigned push_peer_cycles = 0;
  int unsigned pop_peer_cycles = 0;
  int unsigned pop_fire_count = 0;
  int unsigned pop_edges = 0;
  int unsigned push_edges = 0;

  always @(negedge push_running) push_falls++;
  always @(posedge push_running) push_rises++;
  // Count a pop reset after the edges of its own time step, which may still pop
  always @(negedge pop_rst_raw_n) begin
    #1;
    pop_resets++;
  end

  // An item pushed while the pop side is blocked, by a push side that has not
  // been through the handshake since, is cleared before the pop side runs again
  always @(negedge pop_running) begin
    pop_falls++;
    push_rises_at_pop_fall = push_rises;
  end

  function automatic item_t make_item(int unsigned seq);
    return {seq[SEQ_W-1:0], ~seq[SEQ_W-1:0]};
  endfunction

  task automatic report_error(string text);
    errors++;
    case_errors++;
    if (case_errors <= 5) $display("  error at %0t ps: %s", $time, text);
  endtask

  // Push driver: hold each item until accepted
  always @(posedge push_clk) begin
    push_edges++;
    if (push_valid && push_ready) begin
      item_push_falls[next_seq%MAX_ITEMS] = push_falls;
      item_pop_falls[next_seq%MAX_ITEMS] = pop_falls;
      item_pop_resets[next_seq%MAX_ITEMS] = pop_resets;
      item_doomed[next_seq%MAX_ITEMS] = !pop_running && (push_rises == push_rises_at_pop_fall);
      if (watch_first && pushed_count == 0) first_seq_after_reset = next_seq;
      next_seq++;
      pushed_count++;
      if (push_left != 0) push_left--;
    end
    if (push_valid && !push_ready) begin
      push_valid <= 1'b1;
    end else if (push_left != 0 && $urandom_range(99) >= push_stall) begin
      push_valid <= 1'b1;
      push_data  <= make_item(next_seq);
    end else begin
      push_valid <= 1'b0;
    end
  end

  // Pop monitor: order, integrity, staleness and loss against the model
  always @(posedge pop_clk) begin
    pop_edges++;
    if (pop_valid && pop_ready) begin
      int unsigned seq;
      int unsigned slot;
      seq  = int'(pop_data[2*SEQ_W-1:SEQ_W]);
      slot = seq % MAX_ITEMS;
      pop_fire_count++;
      if (pop_data[SEQ_W-1:0] != ~pop_data[2*SEQ_W-1:SEQ_W]) begin
        report_error($sformatf("corrupt item %h", pop_data));
      end else if (seq >= next_seq || seq <= last_popped) begin
        report_error(
            $sformatf(
            "item %0d out of order (last %0d, pushed up to %0d)", seq, last_popped, next_seq));
      end else begin
        if (item_pop_falls[slot] != pop_falls) begin
          report_error($sformatf("stale item %0d after the pop side left RUN", seq));
        end
        if (item_pop_resets[slot] != pop_resets) begin
          report_error($sformatf("stale item %0d pushed before a pop-side reset", seq));
        end
        if (item_doomed[slot]) begin
          report_error($sformatf("stale item %0d pushed into a clearing FIFO", seq));
        end
        if (seq != last_popped + 1 &&
            item_push_falls[(last_popped+1)%MAX_ITEMS] + item_pop_falls[(last_popped+1)%MAX_ITEMS]
            == push_falls + pop_falls) begin
          report_error($sformatf("items %0d to %0d lost without a reset", last_popped + 1, seq - 1
                       ));
        end
        if (watch_first && !first_seen) begin
          first_seen   = 1'b1;
          first_popped = seq;
        end
        last_popped = seq;
        popped_count++;
      end
    end
    pop_ready <= pop_enable && ($urandom_range(99) >= pop_stall);
  end

  // Blocking: nothing moves while either side is in reset
  always @(posedge push_clk) begin
    if (!push_rst_raw_n && !push_raw_prev && push_ready) begin
      report_error("push ready during push reset");
    end
    push_raw_prev = push_rst_raw_n;
    if (push_peer_cycles >= BLOCK_CYCLES && push_ready) begin
      report_error("push ready while the pop side is in reset");
    end
    push_peer_cycles = pop_rst_raw_n ? 0 : push_peer_cycles + 1;
  end

  always @(posedge pop_clk) begin
    if (!pop_rst_raw_n && !pop_raw_prev && pop_valid) report_error("pop valid during pop reset");
    pop_raw_prev = pop_rst_raw_n;
    if (pop_peer_cycles >= BLOCK_CYCLES && pop_valid) begin
      report_error("pop valid while the push side is in reset");
    end
    pop_peer_cycles = push_rst_raw_n ? 0 : pop_peer_cycles + 1;
  end

  // Case helpers
  task automatic set_clocks(int unsigned push_period, int unsigned pop_period, int unsigned offset);
    push_half = push_period / 2;
    pop_half  = pop_period / 2;
    if (offset != 0) #(offset);
  endtask

  task automatic reset_both();
    push_left  = 0;
    pop_enable = 1'b0;
    #(push_half * 2);
    push_rst_raw_n = 1'b0;
    pop_rst_raw_n  = 1'b0;
    #(10 * (push_half + pop_half));
    push_rst_raw_n = 1'b1;
    pop_rst_raw_n = 1'b1;
    last_popped = next_seq - 1;
    wait (push_running && pop_running);
  endtask

  task automatic wait_cycles(int unsigned cycles);
    #(cycles * 2 * ((push_half > pop_half) ? push_half : pop_half));
  endtask

  task automatic drain_and_check(string name, int unsigned start_errors);
    push_left  = 0;
    pop_enable = 1'b1;
    wait (!push_valid);
    wait_cycles(40);
    if (last_popped != next_seq - 1) begin
      report_error(
          $sformatf(
          "traffic did not resume: last popped %0d, last pushed %0d", last_popped, next_seq - 1));
    end
    if (errors == start_errors) $display("PASS %s", name);
    else $display("FAIL %s", name);
  endtask

  task automatic run_traffic(string name, int unsigned push_period, int unsigned pop_period,
                             int unsigned offset, int unsigned items);
    int unsigned start_errors = errors;
    $display("running %s (push %0d ps, pop %0d ps)", name, push_period, pop_period);
    case_errors = 0;
    set_clocks(push_period, pop_period, offset);
    reset_both();
    push_stall = $urandom_range(40);
    pop_stall  = $urandom_range(40);
    pop_enable = 1'b1;
    push_left  = items;
    wait (push_left == 0);
    drain_and_check(name, start_errors);
  endtask

  // Resets of one or both sides at random points of random traffic
  task automatic run_resets(string name, int unsigned push_period, int unsigned pop_period,
                            bit reset_push, bit reset_pop, int unsigned count);
    int unsigned start_errors = errors;
    $display("running %s (push %0d ps, pop %0d ps)", name, push_period, pop_period);
    case_errors = 0;
    set_clocks(push_period, pop_period, 0);
    reset_both();
    push_stall = 20;
    pop_stall  = 20;
    pop_enable = 1'b1;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned length;
      push_left = 1000;
      #($urandom_range(40 * push_half, 4 * push_half));
      length = (i % 3 == 0) ? $urandom_range(push_half / 2, 10) :
          $urandom_range(20 * (push_half + pop_half), 100);
      if (reset_push && (!reset_pop || i % 2 == 0)) push_rst_raw_n = 1'b0;
      if (reset_pop && (!reset_push || i % 3 != 1)) begin
        #($urandom_range(3 * pop_half, 1));
        pop_rst_raw_n = 1'b0;
      end
      #(length);
      push_rst_raw_n = 1'b1;
      #($urandom_range(2 * pop_half, 1));
      pop_rst_raw_n = 1'b1;
    end
    wait (push_running && pop_running);
    push_left = 200;
    wait (push_left == 0);
    drain_and_check(name, start_errors);
  endtask

  // First access after each reset: valid and ready held high throughout
  task automatic run_first_access(string name, bit reset_push);
    int unsigned start_errors = errors;
    $display("running %s", name);
    case_errors = 0;
    set_clocks(2222, 3333, 0);
    for (int unsigned i = 0; i < 6; i++) begin
      reset_both();
      push_stall = 0;
      pop_stall  = 0;
      pop_enable = 1'b1;
      push_left  = 1 << 20;
      wait_cycles(20);
      if (reset_push) push_rst_raw_n = 1'b0;
      else pop_rst_raw_n = 1'b0;
      #($urandom_range(30 * pop_half, 100));
      push_rst_raw_n = 1'b1;
      pop_rst_raw_n  = 1'b1;
      wait (!push_running && !pop_running);
      pushed_count = 0;
      watch_first  = 1'b1;
      first_seen   = 1'b0;
      wait (push_running && pop_running);
      wait_cycles(40);
      if (!first_seen || first_popped != first_seq_after_reset) begin
        report_error(
            $sformatf(
            "first item after reset %0d, first popped %0d", first_seq_after_reset, first_popped));
      end
      watch_first = 1'b0;
    end
    drain_and_check(name, start_errors);
  endtask

  // An idle FIFO with both pointers at 5, then one side reset alone
  task automatic run_stale_pointer(string name, bit reset_push);
    int unsigned start_errors = errors;
    int unsigned fires;
    $display("running %s", name);
    case_errors = 0;
    for (int unsigned i = 0; i < 12; i++) begin
      set_clocks(2222 + 300 * (i % 4), 3333 - 500 * (i % 3), $urandom_range(3000));
      reset_both();
      push_stall = 0;
      pop_stall  = 0;
      pop_enable = 1'b1;
      push_left  = 5;
      wait (push_left == 0);
      wait_cycles(20);
      fires = pop_fire_count;
      if (reset_push) push_rst_raw_n = 1'b0;
      else pop_rst_raw_n = 1'b0;
      #($urandom_range(8 * (push_half + pop_half), 1));
      push_rst_raw_n = 1'b1;
      pop_rst_raw_n  = 1'b1;
      wait (push_running && pop_running);
      wait_cycles(30);
      if (pop_fire_count != fires) report_error("an idle FIFO replayed entries after a reset");
      // Fill it completely with the pop side stalled
      pop_enable = 1'b0;
      wait_cycles(4);
      pushed_count = 0;
      push_left = 2 * DEPTH;
      wait_cycles(40);
      if (pushed_count != DEPTH) begin
        report_error($sformatf("FIFO took %0d items with the pop side stalled", pushed_count));
      end
      pop_enable = 1'b1;
      wait (push_left == 0);
      wait_cycles(40);
    end
    drain_and_check(name, start_errors);
  endtask

  // Throughput with no stalls, in items per cycle of the slower clock
  task automatic run_throughput(string name, int unsigned push_period, int unsigned pop_period);
    int unsigned start_count;
    int unsigned start_edges;
    int unsigned start_push_edges;
    int unsigned start_errors = errors;
    real rate;
    int unsigned slow_cycles;
    case_errors = 0;
    set_clocks(push_period, pop_period, 0);
    reset_both();
    push_stall = 0;
    pop_stall  = 0;
    pop_enable = 1'b1;
    push_left  = 4000;
    wait_cycles(100);
    start_count = pop_fire_count;
    start_edges = pop_edges;
    start_push_edges = push_edges;
    wait_cycles(2000);
    slow_cycles = (pop_period >= push_period) ? pop_edges - start_edges :
        push_edges - start_push_edges;
    rate = real'(pop_fire_count - start_count) / real'(slow_cycles);
    push_left = 0;
    $display("FIGURE %s: %0.2f items per slower-clock cycle (target 1.00)", name, rate);
    if (rate < 0.99) report_error("throughput below one item per slower-clock cycle");
    drain_and_check(name, start_errors);
  endtask

  initial begin
    #1;
    push_rst_raw_n = 1'b0;
    pop_rst_raw_n  = 1'b0;
    run_traffic("fifo_ratio_450_300", 2222, 3333, 0, 3000);
    run_traffic("fifo_ratio_300_450", 3333, 2222, 0, 3000);
    run_traffic("fifo_ratio_1_1_offset", 2500, 2500, 900, 3000);
    run_traffic("fifo_ratio_7_3", 3000, 7000, 0, 2000);
    run_traffic("fifo_ratio_3_7", 7000, 3000, 0, 2000);
    run_resets("fifo_push_reset_traffic", 2222, 3333, 1'b1, 1'b0, 30);
    run_resets("fifo_pop_reset_traffic", 2222, 3333, 1'b0, 1'b1, 30);
    run_resets("fifo_push_reset_fast_pop", 7000, 3000, 1'b1, 1'b0, 20);
    run_resets("fifo_pop_reset_fast_push", 3000, 7000, 1'b0, 1'b1, 20);
    run_resets("fifo_both_resets_traffic", 2500, 2600, 1'b1, 1'b1, 40);
    run_first_access("fifo_first_access_push_reset", 1'b1);
    run_first_access("fifo_first_access_pop_reset", 1'b0);
    run_stale_pointer("fifo_stale_pointer_push_reset", 1'b1);
    run_stale_pointer("fifo_stale_pointer_pop_reset", 1'b0);
    run_throughput("fifo_throughput_1_1", 2500, 2500);
    run_throughput("fifo_throughput_450_300", 2222, 3333);
    $display("async FIFO: %0d errors", errors);
    if (errors != 0) $fatal(1, "async FIFO test failed");
    $finish;
  end

endmodule
