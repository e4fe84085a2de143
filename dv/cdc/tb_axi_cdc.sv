// AXI4 port clock-crossing testbench

`timescale 1ps / 1ps

module tb_axi_cdc;

  import wp_axi_pkg::*;

  localparam int unsigned NUM_CHANNELS = 5;
  localparam int unsigned CHANNEL_AW = 0;
  localparam int unsigned CHANNEL_W = 1;
  localparam int unsigned CHANNEL_AR = 2;
  localparam int unsigned CHANNEL_B = 3;
  localparam int unsigned CHANNEL_R = 4;
  localparam int unsigned BLOCK_CYCLES = 6;
  localparam int unsigned TAG_MASK[NUM_CHANNELS] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFF,
      32'hFFFF_FFFF
  };

  // Clocks: tile on the manager side, network on the subordinate side
  logic mgr_clk = 1'b0;
  logic sub_clk = 1'b0;
  logic mgr_rst_n = 1'b1;
  logic sub_rst_n = 1'b1;
  int unsigned mgr_half = 1667;
  int unsigned sub_half = 1111;

  always begin
    #(mgr_half) mgr_clk = ~mgr_clk;
  end

  always begin
    #(sub_half) sub_clk = ~sub_clk;
  end

  ini256_req_t mgr_req;
  ini256_rsp_t mgr_rsp;
  ini256_req_t sub_req;
  ini256_rsp_t sub_rsp;
  logic mgr_peer_rst_n;
  logic sub_peer_rst_n;

  wp_axi_cdc #(
      .req_t(ini256_req_t),
      .rsp_t(ini256_rsp_t)
  ) u_dut (
      .mgr_clk(mgr_clk),
      .mgr_rst_n(mgr_rst_n),
      .mgr_req(mgr_req),
      .mgr_rsp(mgr_rsp),
      .mgr_peer_rst_n(mgr_peer_rst_n),
      .sub_clk(sub_clk),
      .sub_rst_n(sub_rst_n),
      .sub_req(sub_req),
      .sub_rsp(sub_rsp),
      .sub_peer_rst_n(sub_peer_rst_n)
  );

  // Channel view: push and pop handshakes indexed by channel
  logic [NUM_CHANNELS-1:0] push_valid = '0;
  logic [NUM_CHANNELS-1:0] push_ready;
  logic [31:0] push_tag[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] pop_valid;
  logic [NUM_CHANNELS-1:0] pop_ready = '0;
  logic [31:0] pop_tag[NUM_CHANNELS];
  bit from_mgr[NUM_CHANNELS] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0};

  always_comb begin
    mgr_req = '0;
    mgr_req.aw_valid = push_valid[CHANNEL_AW];
    mgr_req.aw.addr = 40'(push_tag[CHANNEL_AW]);
    mgr_req.w_valid = push_valid[CHANNEL_W];
    mgr_req.w.data = 256'(push_tag[CHANNEL_W]);
    mgr_req.ar_valid = push_valid[CHANNEL_AR];
    mgr_req.ar.addr = 40'(push_tag[CHANNEL_AR]);
    mgr_req.b_ready = pop_ready[CHANNEL_B];
    mgr_req.r_ready = pop_ready[CHANNEL_R];
    sub_rsp = '0;
    sub_rsp.aw_ready = pop_ready[CHANNEL_AW];
    sub_rsp.w_ready = pop_ready[CHANNEL_W];
    sub_rsp.ar_ready = pop_ready[CHANNEL_AR];
    sub_rsp.b_valid = push_valid[CHANNEL_B];
    sub_rsp.b.id = 8'(push_tag[CHANNEL_B]);
    sub_rsp.r_valid = push_valid[CHANNEL_R];
    sub_rsp.r.data = 256'(push_tag[CHANNEL_R]);
    push_ready = {
      sub_req.r_ready, sub_req.b_ready, mgr_rsp.ar_ready, mgr_rsp.w_ready, mgr_rsp.aw_ready
    };
    pop_valid = {
      mgr_rsp.r_valid, mgr_rsp.b_valid, sub_req.ar_valid, sub_req.w_valid, sub_req.aw_valid
    };
    pop_tag[CHANNEL_AW] = sub_req.aw.addr[31:0];
    pop_tag[CHANNEL_W] = sub_req.w.data[31:0];
    pop_tag[CHANNEL_AR] = sub_req.ar.addr[31:0];
    pop_tag[CHANNEL_B] = 32'(mgr_rsp.b.id);
    pop_tag[CHANNEL_R] = mgr_rsp.r.data[31:0];
  end

  // Model: one queue of expected tags per channel
  // An item pushed between a reset and the reopening of both sides may be cleared
  // or delivered, depending on when the other side notices the reset
  typedef struct {
    logic [31:0] tag;
    bit maybe;
  } item_t;

  item_t expected_q[NUM_CHANNELS][$];
  bit reset_window = 1'b0;
  int unsigned next_tag[NUM_CHANNELS];
  int unsigned delivered[NUM_CHANNELS];
  int unsigned push_left = 0;
  int unsigned stall = 20;
  bit traffic_on = 1'b0;
  int unsigned errors = 0;
  int unsigned case_errors = 0;
  int unsigned mgr_opens = 0;
  int unsigned sub_opens = 0;
  int unsigned mgr_opens_at_sub_close = 0;
  int unsigned sub_opens_at_mgr_close = 0;

  function automatic void report_error(string text);
    errors++;
    case_errors++;
    if (case_errors <= 6) $display("  error at %0t ps: %s", $time, text);
  endfunction

  // A FIFO is cleared once its pop side closes. A reset while the pop side is still
  // closed clears it too, unless the pop side opens before it notices.
  function automatic void clear_toward(bit toward_mgr, bit certain);
    if (toward_mgr) sub_opens_at_mgr_close = sub_opens;
    else mgr_opens_at_sub_close = mgr_opens;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (from_mgr[c] != toward_mgr) begin
        if (certain) expected_q[c].delete();
        else foreach (expected_q[c][i]) expected_q[c][i].maybe = 1'b1;
      end
    end
  endfunction

  always @(posedge mgr_peer_rst_n) mgr_opens++;
  always @(posedge sub_peer_rst_n) sub_opens++;
  always @(negedge mgr_peer_rst_n) clear_toward(1'b1, 1'b1);
  always @(negedge sub_peer_rst_n) clear_toward(1'b0, 1'b1);

  always @(negedge mgr_rst_n or negedge sub_rst_n) begin
    reset_window = 1'b1;
    if (!mgr_peer_rst_n) clear_toward(1'b1, 1'b0);
    if (!sub_peer_rst_n) clear_toward(1'b0, 1'b0);
  end

  always @(posedge mgr_clk) begin
    if (mgr_peer_rst_n && sub_peer_rst_n && mgr_rst_n && sub_rst_n) reset_window = 1'b0;
  end

  // Record one push. An item pushed toward a closed side, by a side that has not
  // reopened since, may already be cleared.
  function automatic void record_push(int unsigned channel);
    item_t item;
    bit doomed;
    if (from_mgr[channel]) doomed = !sub_peer_rst_n && mgr_opens == mgr_opens_at_sub_close;
    else doomed = !mgr_peer_rst_n && sub_opens == sub_opens_at_mgr_close;
    item.tag   = push_tag[channel] & TAG_MASK[channel];
    item.maybe = reset_window || doomed;
    expected_q[channel].push_back(item);
  endfunction

  function automatic void check_pop(int unsigned channel);
    logic [31:0] tag = pop_tag[channel] & TAG_MASK[channel];
    while (expected_q[channel].size() != 0 && expected_q[channel][0].maybe &&
           expected_q[channel][0].tag != tag) begin
      void'(expected_q[channel].pop_front());
    end
    if (expected_q[channel].size() == 0) begin
      report_error($sformatf("channel %0d delivered %h with nothing outstanding", channel, tag));
    end else if (expected_q[channel][0].tag != tag) begin
      report_error($sformatf(
                   "channel %0d delivered %h, expected %h", channel, tag, expected_q[channel][0].tag
                   ));
      expected_q[channel].delete();
    end else begin
      void'(expected_q[channel].pop_front());
      delivered[channel]++;
    end
  endfunction

  // Drivers and monitors on each clock
  task automatic side_edge(bit mgr_side);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (from_mgr[c] == mgr_side) begin
        if (push_valid[c] && push_ready[c]) begin
          record_push(c);
          next_tag[c]++;
        end
        if (push_valid[c] && !push_ready[c]) begin
          push_valid[c] <= 1'b1;
        end else if (traffic_on && push_left != 0 && $urandom_range(99) >= stall) begin
          push_valid[c] <= 1'b1;
          push_tag[c]   <= next_tag[c];
        end else begin
          push_valid[c] <= 1'b0;
        end
      end else begin
        if (pop_valid[c] && pop_ready[c]) check_pop(c);
        pop_ready[c] <= traffic_on && ($urandom_range(99) >= stall);
      end
    end
  endtask

  always @(posedge mgr_clk) side_edge(1'b1);
  always @(posedge sub_clk) side_edge(1'b0);

  // Blocking: a side closes within a few cycles of the other side's reset, and
  // nothing moves on a closed side
  int unsigned mgr_peer_cycles = 0;
  int unsigned sub_peer_cycles = 0;

  always @(posedge mgr_clk) begin
    if (mgr_peer_cycles >= BLOCK_CYCLES && mgr_peer_rst_n) begin
      report_error("manager side open while the subordinate side is in reset");
    end
    if (!mgr_peer_rst_n && (mgr_rsp.aw_ready || mgr_rsp.w_ready || mgr_rsp.ar_ready ||
                            mgr_rsp.b_valid || mgr_rsp.r_valid)) begin
      report_error("manager-side handshake while closed");
    end
    mgr_peer_cycles = sub_rst_n ? 0 : mgr_peer_cycles + 1;
  end

  always @(posedge sub_clk) begin
    if (sub_peer_cycles >= BLOCK_CYCLES && sub_peer_rst_n) begin
      report_error("subordinate side open while the manager side is in reset");
    end
    if (!sub_peer_rst_n && (sub_req.aw_valid || sub_req.w_valid || sub_req.ar_valid ||
                            sub_req.b_ready || sub_req.r_ready)) begin
      report_error("subordinate-side handshake while closed");
    end
    sub_peer_cycles = mgr_rst_n ? 0 : sub_peer_cycles + 1;
  end

  task automatic run_case(string name, bit reset_mgr, bit reset_sub, int unsigned count,
                          int unsigned case_stall);
    int unsigned start_errors = errors;
    int unsigned start_delivered[NUM_CHANNELS];
    $display("running %s", name);
    case_errors = 0;
    stall = case_stall;
    traffic_on = 1'b1;
    for (int unsigned i = 0; i < count; i++) begin
      push_left = 1;
      #($urandom_range(200 * mgr_half, 10 * mgr_half));
      if (reset_mgr && (!reset_sub || i % 2 == 0)) mgr_rst_n = 1'b0;
      if (reset_sub && (!reset_mgr || i % 3 != 1)) sub_rst_n = 1'b0;
      #($urandom_range(20 * mgr_half, 50));
      mgr_rst_n = 1'b1;
      sub_rst_n = 1'b1;
    end
    wait (mgr_peer_rst_n && sub_peer_rst_n);
    for (int c = 0; c < NUM_CHANNELS; c++) start_delivered[c] = delivered[c];
    push_left = 1;
    #(400 * mgr_half);
    push_left = 0;
    #(100 * mgr_half);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      while (expected_q[c].size() != 0 && expected_q[c][0].maybe) void'(expected_q[c].pop_front());
      if (expected_q[c].size() != 0) begin
        report_error($sformatf("channel %0d: %0d items never arrived", c, expected_q[c].size()));
      end
      if (delivered[c] == start_delivered[c]) begin
        report_error($sformatf("channel %0d: no traffic after the resets", c));
      end
    end
    if (errors == start_errors) $display("PASS %s", name);
    else $display("FAIL %s", name);
  endtask

  initial begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      push_tag[c]  = '0;
      next_tag[c]  = 32'h100 * c + 1;
      delivered[c] = 0;
    end
    #1;
    mgr_rst_n = 1'b0;
    sub_rst_n = 1'b0;
    #(20 * mgr_half);
    mgr_rst_n = 1'b1;
    sub_rst_n = 1'b1;
    wait (mgr_peer_rst_n && sub_peer_rst_n);
    run_case("axi_cdc_traffic", 1'b0, 1'b0, 1, 30);
    run_case("axi_cdc_manager_reset", 1'b1, 1'b0, 12, 30);
    run_case("axi_cdc_subordinate_reset", 1'b0, 1'b1, 12, 30);
    run_case("axi_cdc_both_resets", 1'b1, 1'b1, 12, 30);
    run_case("axi_cdc_first_access", 1'b1, 1'b1, 8, 0);
    $display("AXI clock crossing: %0d errors", errors);
    if (errors != 0) $fatal(1, "AXI clock-crossing test failed");
    $finish;
  end

endmodule
