// RAM wrapper testbench

`timescale 1ps / 1ps

module tb_ram;

  localparam int unsigned NUM_CASES = 10;

  logic clk = 1'b0;
  logic [NUM_CASES-1:0] done;
  int unsigned errors[NUM_CASES];
  int unsigned checks[NUM_CASES];
  int unsigned total_errors;
  int unsigned total_checks;

  always begin
    #1111 clk = ~clk;
  end

  // Register file shapes: both target buffers, the reorder buffer, banks in a count that is
  // not a power of two, and padding in depth and width
  tb_ram_1r1w_case #(
      .DEPTH(128),
      .WIDTH(256)
  ) u_case_128x256 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_case_32x256 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_ram_1r1w_case #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_case_256x256 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_ram_1r1w_case #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_case_300x70 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_ram_1r1w_case #(
      .DEPTH(40),
      .WIDTH(100)
  ) u_case_40x100 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  tb_ram_1r1w_case #(
      .DEPTH(8),
      .WIDTH(1024)
  ) u_case_8x1024 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  // One-port shapes: narrow macros in ten banks, a wide write buffer, one whole macro and a
  // deep array
  tb_ram_1p_case #(
      .DEPTH(600),
      .WIDTH(100)
  ) u_case_1p_600x100 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  tb_ram_1p_case #(
      .DEPTH(8),
      .WIDTH(1024)
  ) u_case_1p_8x1024 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  tb_ram_1p_case #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_case_1p_256x256 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );

  tb_ram_1p_case #(
      .DEPTH(4096),
      .WIDTH(39)
  ) u_case_1p_4096x39 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9]),
      .checks(checks[9])
  );

  // Wait for every case and add up
  initial begin
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int unsigned index = 0; index < NUM_CASES; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] < 1000) begin
        $display("ERROR case %0d compared only %0d reads", index, checks[index]);
        total_errors++;
      end
    end
    $display("ram: %0d reads compared in %0d shapes, %0d errors", total_checks, NUM_CASES,
             total_errors);
    if (total_errors == 0) $display("PASS ram");
    else $display("FAIL ram");
    $finish;
  end

endmodule
