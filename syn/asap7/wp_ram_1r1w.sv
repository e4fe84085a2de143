// ASAP7 one-read one-write RAM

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

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned NUM_BANKS = DEPTH / MACRO_DEPTH;
  localparam int unsigned NUM_SLICES = WIDTH / MACRO_WIDTH;
  localparam int unsigned BANK_W = ADDR_W - MACRO_ADDR_W;

  typedef logic [NUM_SLICES-1:0][MACRO_WIDTH-1:0] word_t;

  word_t [NUM_BANKS-1:0] bank_read_data;
  logic [BANK_W-1:0] read_bank_q;
  logic [BANK_W-1:0] write_bank;
  logic [BANK_W-1:0] read_bank;

  assign write_bank = write_addr[ADDR_W-1:MACRO_ADDR_W];
  assign read_bank  = read_addr[ADDR_W-1:MACRO_ADDR_W];

  // Remember which bank the registered read came from
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_bank_q <= read_bank;
    end
  end

  // Place one macro per bank and 64-bit slice
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_enable && (write_bank == BANK_W'(bank));
    assign bank_read  = read_enable && (read_bank == BANK_W'(bank));

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (bank_read),
          .raddr_in (read_addr[MACRO_ADDR_W-1:0]),
          .rdata_out(bank_read_data[bank][slice]),
          .wen_in   (bank_write),
          .waddr_in (write_addr[MACRO_ADDR_W-1:0]),
          .wdata_in (write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end
  end

  assign read_data = bank_read_data[read_bank_q];

  // Refuse a shape the macros cannot build
  if ((DEPTH % MACRO_DEPTH != 0) || (DEPTH < 2 * MACRO_DEPTH) || (WIDTH % MACRO_WIDTH != 0))
  begin : gen_shape_error
    $error("wp_ram_1r1w: %0d x %0d does not tile into 128 x 64 register files", DEPTH, WIDTH);
  end

endmodule
