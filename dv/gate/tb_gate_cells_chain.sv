// Flop chain check of the sequential cells

`timescale 1ps / 1ps

module tb_gate_cells_chain;

  localparam int unsigned HALF_PERIOD = 1111;
  localparam int unsigned STAGES = 4;
  localparam int unsigned CYCLES = 400;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned PULSE_CYCLE = 200;
  localparam int unsigned PULSE_CYCLES = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic chain_in = 1'b0;
  logic enable_in = 1'b0;
  logic data_history[CYCLES];
  logic enable_history[CYCLES];
  wire [STAGES:0] plain_q;
  wire [STAGES:0] async_qn;
  wire front_q;
  wire enable_q;
  wire gated_clk;
  wire gated_q;
  wire back_q;

  int unsigned cycle = 0;
  int unsigned release_cycle = RESET_CYCLES;
  int unsigned checks = 0;
  int unsigned errors = 0;
  logic gated_expected = 1'b0;
  logic back_expected = 1'b0;
  bit gated_known = 1'b0;
  bit back_known = 1'b0;

  assign plain_q[0] = chain_in;
  assign async_qn[0] = chain_in;

  // Plain and asynchronous-reset chains
  for (genvar stage = 1; stage <= STAGES; stage++) begin : gen_stage
    DFFHQx4_ASAP7_75t_R u_plain (
        .Q  (plain_q[stage]),
        .D  (plain_q[stage-1]),
        .CLK(clk)
    );

    // Odd stages reset, even stages set
    if (stage % 2 == 1) begin : gen_reset
      DFFASRHQNx1_ASAP7_75t_R u_async (
          .QN    (async_qn[stage]),
          .D     (async_qn[stage-1]),
          .RESETN(rst_n),
          .SETN  (1'b1),
          .CLK   (clk)
      );
    end else begin : gen_set
      DFFASRHQNx1_ASAP7_75t_R u_async (
          .QN    (async_qn[stage]),
          .D     (async_qn[stage-1]),
          .RESETN(1'b1),
          .SETN  (rst_n),
          .CLK   (clk)
      );
    end
  end

  // Gated stage between two flops on the free clock
  DFFHQx4_ASAP7_75t_R u_front (
      .Q  (front_q),
      .D  (chain_in),
      .CLK(clk)
  );

  DFFHQx4_ASAP7_75t_R u_enable (
      .Q  (enable_q),
      .D  (enable_in),
      .CLK(clk)
  );

  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(gated_clk),
      .ENA (enable_q),
      .SE  (1'b0),
      .CLK (clk)
  );

  DFFHQx4_ASAP7_75t_R u_gated (
      .Q  (gated_q),
      .D  (front_q),
      .CLK(gated_clk)
  );

  DFFHQx4_ASAP7_75t_R u_back (
      .Q  (back_q),
      .D  (gated_q),
      .CLK(clk)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Compare one output with its expected value
  task automatic expect_bit(input string name, input logic actual, input logic expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("gate-cells: cycle %0d %s is %b, expected %b", cycle, name, actual, expected);
      end
    end
  endtask

  // Check every stage after the edge of this cycle
  task automatic check_cycle();
    logic expected;
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (cycle + 1 >= stage) begin
        expect_bit($sformatf("plain stage %0d", stage), plain_q[stage],
                   data_history[cycle+1-stage]);
      end
      if (!rst_n) begin
        expect_bit($sformatf("async stage %0d in reset", stage), async_qn[stage], stage % 2 == 1);
      end else if (cycle + 1 >= release_cycle + stage) begin
        expected = data_history[cycle+1-stage] ^ (stage % 2 == 1);
        expect_bit($sformatf("async stage %0d", stage), async_qn[stage], expected);
      end
    end

    // The gated flop loads at this edge if the enable was set a cycle before
    back_expected = gated_expected;
    back_known = gated_known;
    if (cycle >= 1 && enable_history[cycle-1]) begin
      gated_expected = data_history[cycle-1];
      gated_known = 1'b1;
    end
    expect_bit("front", front_q, data_history[cycle]);
    expect_bit("enable", enable_q, enable_history[cycle]);
    if (gated_known) expect_bit("gated", gated_q, gated_expected);
    if (back_known) expect_bit("back", back_q, back_expected);
  endtask

  initial begin
    $display("gate-cells: %0d-stage flop chains and a gated stage for %0d cycles", STAGES, CYCLES);
    for (int index = 0; index < CYCLES; index++) begin
      data_history[index] = 1'($urandom);
      enable_history[index] = 1'($urandom);
    end

    // Drive each cycle on the falling edge and check it on the next
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      chain_in = data_history[cycle];
      enable_in = enable_history[cycle];
      rst_n = !(cycle < RESET_CYCLES || (cycle >= PULSE_CYCLE && cycle < PULSE_CYCLE + PULSE_CYCLES));
      if (cycle == PULSE_CYCLE + PULSE_CYCLES) release_cycle = cycle;
      @(posedge clk);

      // Pulse the reset inside the high phase, away from either edge
      if (cycle == PULSE_CYCLE - 1) begin
        #(HALF_PERIOD / 2) rst_n = 1'b0;
        #1 for (int stage = 1; stage <= STAGES; stage++) begin
          expect_bit($sformatf("async stage %0d at reset", stage), async_qn[stage], stage % 2 == 1);
        end
      end
      @(negedge clk);
      check_cycle();
    end

    if (errors != 0) begin
      $fatal(1, "gate-cells: FAIL, %0d of %0d checks", errors, checks);
    end
    $display("gate-cells: PASS, %0d checks", checks);
    $finish;
  end

endmodule
