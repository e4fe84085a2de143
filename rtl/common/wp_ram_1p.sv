// One-port RAM

module wp_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural model; synthesis maps the array to the platform's one-port macros
  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      memory_q[addr] <= write_data;
    end
  end

  // Register read data one cycle after a read. The macros define read data only in the cycle
  // after a read, so the model returns unknown data after a write or an idle cycle.
  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= memory_q[addr];
    end else begin
      read_data <= 'x;
    end
  end

endmodule
