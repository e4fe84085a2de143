// Sequential cells against the PDK models

`timescale 1ps / 1ps

module tb_gate_cells_pdk;

  localparam int unsigned HALF_PERIOD = 1110;
  localparam int unsigned CYCLES = 5000;
  localparam int unsigned STEP = 10;
  localparam int unsigned EDGE_GAP = 100;

  logic clk = 1'b0;
  logic plain_d = 1'b0;
  logic async_d = 1'b0;
  logic resetn = 1'b1;
  logic setn = 1'b1;
  logic enable = 1'b0;
  logic scan_enable = 1'b0;
  wire pdk_q;
  wire model_q;
  wire pdk_qn;
  wire model_qn;
  wire pdk_gclk;
  wire model_gclk;

  int unsigned samples = 0;
  int unsigned errors = 0;
  int unsigned q_toggles = 0;
  int unsigned qn_toggles = 0;
  int unsigned gclk_pulses = 0;
  int unsigned resets = 0;
  int unsigned sets = 0;
  bit running = 1'b1;

  // PDK cells
  DFFHQx4_ASAP7_75t_R u_pdk_plain (
      .Q  (pdk_q),
      .D  (plain_d),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_pdk_async (
      .QN    (pdk_qn),
      .D     (async_d),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );

  ICGx1_ASAP7_75t_R u_pdk_gate (
      .GCLK(pdk_gclk),
      .ENA (enable),
      .SE  (scan_enable),
      .CLK (clk)
  );

  // Models under test
  DFFHQx4_ASAP7_75t_R_model u_model_plain (
      .Q  (model_q),
      .D  (plain_d),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R_model u_model_async (
      .QN    (model_qn),
      .D     (async_d),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );

  ICGx1_ASAP7_75t_R_model u_model_gate (
      .GCLK(model_gclk),
      .ENA (enable),
      .SE  (scan_enable),
      .CLK (clk)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Wait a random time, landing on the step grid away from both clock edges
  task automatic wait_random(input int unsigned longest);
    int unsigned offset;
    #(STEP * (1 + $urandom_range(longest / STEP)));
    offset = $time % HALF_PERIOD;
    while (offset < EDGE_GAP || offset > HALF_PERIOD - EDGE_GAP) begin
      #(STEP);
      offset = $time % HALF_PERIOD;
    end
  endtask

  // Drive the data and enable inputs
  initial while (running) begin
    wait_random(3 * HALF_PERIOD);
    case ($urandom_range(3))
      0: plain_d = ~plain_d;
      1: async_d = ~async_d;
      2: enable = ~enable;
      default: scan_enable = $urandom_range(7) == 0 ? ~scan_enable : 1'b0;
    endcase
  end

  // Pulse set or reset, never both at once
  initial while (running) begin
    wait_random(16 * HALF_PERIOD);
    if ($urandom_range(1) == 0) begin
      resetn = 1'b0;
      resets++;
      wait_random(4 * HALF_PERIOD);
      resetn = 1'b1;
    end else begin
      setn = 1'b0;
      sets++;
      wait_random(4 * HALF_PERIOD);
      setn = 1'b1;
    end
  end

  // Count output activity
  always @(pdk_q) q_toggles++;
  always @(pdk_qn) qn_toggles++;
  always @(posedge pdk_gclk) gclk_pulses++;

  // Compare outputs between the stimulus steps
  initial begin
    #(STEP / 2);
    forever begin
      samples++;
      if ({pdk_q, pdk_qn, pdk_gclk} !== {model_q, model_qn, model_gclk}) begin
        errors++;
        if (errors <= 20) begin
          $display("gate-cells: %0t ps pdk q %b qn %b gclk %b, model q %b qn %b gclk %b", $time,
                   pdk_q, pdk_qn, pdk_gclk, model_q, model_qn, model_gclk);
        end
      end
      #(STEP);
    end
  end

  initial begin
    $display("gate-cells: comparing the models with the PDK cells for %0d cycles", CYCLES);
    repeat (CYCLES) @(posedge clk);
    running = 1'b0;
    $display("gate-cells: %0d samples, %0d Q and %0d QN changes, %0d gated clocks", samples,
             q_toggles, qn_toggles, gclk_pulses);
    $display("gate-cells: %0d reset and %0d set pulses", resets, sets);
    if (errors != 0 || q_toggles < 100 || qn_toggles < 100 || gclk_pulses < 100) begin
      $fatal(1, "gate-cells: FAIL, %0d mismatched samples", errors);
    end
    $display("gate-cells: PASS, models match the PDK cells");
    $finish;
  end

endmodule
