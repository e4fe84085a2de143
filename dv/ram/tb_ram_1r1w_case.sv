// One-read one-write RAM case

`timescale 1ps / 1ps

module tb_ram_1r1w_case #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 256
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = 8 * DEPTH + 4000;

  logic write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [WIDTH-1:0] read_data;

  logic [WIDTH-1:0] reference[DEPTH];
  bit known[DEPTH];
  bit expect_valid;
  logic [WIDTH-1:0] expect_data;
  logic [ADDR_W-1:0] expect_addr;
  bit check_valid;
  logic [WIDTH-1:0] check_data;
  logic [ADDR_W-1:0] check_addr;

  wp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk         (clk),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Drive random writes and reads between edges and compare each read with the reference
  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    expect_valid = 1'b0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_valid = expect_valid;
      check_data = expect_data;
      check_addr = expect_addr;

      // Write one row in two cycles and read in three; a read of the row written in the same
      // cycle is undefined and is not compared
      write_enable = ($urandom_range(1) == 1);
      write_addr = ADDR_W'($urandom_range(DEPTH - 1));
      write_data = random_word();
      read_enable = ($urandom_range(2) != 0);
      read_addr = ADDR_W'($urandom_range(DEPTH - 1));
      expect_valid = read_enable && known[read_addr] && !(write_enable && write_addr == read_addr);
      expect_data = reference[read_addr];
      expect_addr = read_addr;
      if (write_enable) begin
        reference[write_addr] = write_data;
        known[write_addr] = 1'b1;
      end

      // Compare the read of the last cycle after the inputs have moved on
      #1;
      if (check_valid) begin
        checks++;
        if (read_data !== check_data) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR %0d x %0d: read of row %0d returned %h, expected %h", DEPTH, WIDTH,
                     check_addr, read_data, check_data);
          end
        end
      end
    end
    @(negedge clk);
    write_enable = 1'b0;
    read_enable = 1'b0;
    $display("ram: %0d x %0d one-read one-write, %0d reads compared, %0d errors", DEPTH, WIDTH,
             checks, errors);
    done = 1'b1;
  end

endmodule
