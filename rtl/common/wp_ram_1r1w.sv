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

  // Register read data one cycle after the address. The macros define read data only in the
  // cycle after a read enable and not for an address written in the same cycle, so the model
  // returns unknown data otherwise to expose any design that relies on either.
  always_ff @(posedge clk) begin
    if (read_enable && !(write_enable && write_addr == read_addr)) begin
      read_data <= memory_q[read_addr];
    end else begin
      read_data <= 'x;
    end
  end

endmodule
