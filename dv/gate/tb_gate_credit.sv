// Routed credit unit reset check

`timescale 1ps / 1ps

module tb_gate_credit;

  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned NUM_DIRS = 4;
  localparam int unsigned NUM_VCS = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned PORT_BITS = NUM_PORTS * NUM_VCS;
  localparam int unsigned DIR_BITS = NUM_DIRS * NUM_VCS;
  localparam int unsigned HALF_PERIOD = 1111;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned CHECK_CYCLES = 10;

  logic clk_noc = 1'b0;
  logic rst_noc_n;
  logic [PORT_BITS-1:0] link_rtr_credit;
  logic [DIR_BITS-1:0] link_rtr_token;
  logic [PORT_BITS-1:0] alloc_credit_spend_setup;
  logic [DIR_BITS-1:0] alloc_token_spend_setup;
  logic [PORT_BITS-1:0] alloc_credit_free_setup;
  logic [PORT_BITS-1:0] alloc_input_grant_q;
  logic [DIR_BITS-1:0] bypass_credit_spend_setup;
  logic [DIR_BITS-1:0] bypass_token_spend_setup;
  logic [DIR_BITS-1:0] bypass_credit_pass_setup;
  logic [DIR_BITS-1:0] bypass_credit_restore_trav;
  logic [DIR_BITS-1:0] bypass_token_restore_trav;
  logic [DIR_BITS-1:0] bypass_credit_land_trav;
  wire [PORT_BITS-1:0] credit_alloc_avail_setup;
  wire [DIR_BITS-1:0] credit_alloc_token_setup;
  wire [PORT_BITS*CREDIT_W-1:0] credit_alloc_count_q;
  wire [DIR_BITS-1:0] credit_alloc_token_q;
  wire [PORT_BITS-1:0] credit_alloc_due_q;
  wire [PORT_BITS-1:0] rtr_link_credit;
  wire [DIR_BITS-1:0] rtr_link_token;

  int unsigned errors = 0;

  wp_router_credit dut (
      .clk_noc                   (clk_noc),
      .rst_noc_n                 (rst_noc_n),
      .link_rtr_credit           (link_rtr_credit),
      .link_rtr_token            (link_rtr_token),
      .alloc_credit_spend_setup  (alloc_credit_spend_setup),
      .alloc_token_spend_setup   (alloc_token_spend_setup),
      .alloc_credit_free_setup   (alloc_credit_free_setup),
      .alloc_input_grant_q       (alloc_input_grant_q),
      .bypass_credit_spend_setup (bypass_credit_spend_setup),
      .bypass_token_spend_setup  (bypass_token_spend_setup),
      .bypass_credit_pass_setup  (bypass_credit_pass_setup),
      .bypass_credit_restore_trav(bypass_credit_restore_trav),
      .bypass_token_restore_trav (bypass_token_restore_trav),
      .bypass_credit_land_trav   (bypass_credit_land_trav),
      .credit_alloc_avail_setup  (credit_alloc_avail_setup),
      .credit_alloc_token_setup  (credit_alloc_token_setup),
      .credit_alloc_count_q      (credit_alloc_count_q),
      .credit_alloc_token_q      (credit_alloc_token_q),
      .credit_alloc_due_q        (credit_alloc_due_q),
      .rtr_link_credit           (rtr_link_credit),
      .rtr_link_token            (rtr_link_token)
  );

  always #(HALF_PERIOD) clk_noc = ~clk_noc;

  // Check every output on the falling edge
  task automatic check_outputs(input string phase);
    logic [6:0] unknown;
    unknown = {$isunknown(credit_alloc_avail_setup), $isunknown(credit_alloc_token_setup),
               $isunknown(credit_alloc_count_q), $isunknown(credit_alloc_token_q),
               $isunknown(credit_alloc_due_q), $isunknown(rtr_link_credit),
               $isunknown(rtr_link_token)};
    if (unknown != '0) begin
      errors++;
      $display("gate: unknown output %s at %0t ps, flags %b", phase, $time, unknown);
      $display("gate:   in the order avail, token, count, token_q, due, credit, token");
    end
  endtask

  initial begin
    // Hold every input idle, with the flops left unknown
    rst_noc_n = 1'b1;
    {link_rtr_credit, link_rtr_token, alloc_credit_spend_setup, alloc_token_spend_setup} = '0;
    {alloc_credit_free_setup, alloc_input_grant_q, bypass_credit_spend_setup} = '0;
    {bypass_token_spend_setup, bypass_credit_pass_setup, bypass_credit_restore_trav} = '0;
    {bypass_token_restore_trav, bypass_credit_land_trav} = '0;
    @(negedge clk_noc);
    $display("gate: outputs before reset are %s",
             $isunknown(credit_alloc_count_q) ? "unknown" : "known");

    // Assert the reset for a few cycles
    $display("gate: reset asserted for %0d cycles", RESET_CYCLES);
    rst_noc_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk_noc);
    check_outputs("in reset");

    // Release it and watch the outputs
    rst_noc_n = 1'b1;
    $display("gate: reset released, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk_noc);
      check_outputs("after reset");
    end

    if (errors != 0) begin
      $fatal(1, "gate: FAIL, %0d cycles with unknown outputs", errors);
    end
    $display("gate: PASS, every output known after reset");
    $finish;
  end

endmodule
