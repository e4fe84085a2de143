// One-read one-write RAM

module wp_ram_1r1w #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural model; synthesis maps the array to the platform's register-file macros
  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory_q[write_addr] <= write_data;
    end
  end

  // Register read data one cycle after the address
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory_q[read_addr];
    end
  end

endmodule
