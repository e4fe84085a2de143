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

  // Register files of the platform, in order: 32 x 46, 64 x 64, 128 x 64
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_DEPTHS[NUM_MACROS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTHS[NUM_MACROS] = '{46, 64, 64};
  localparam int unsigned MACRO_AREAS[NUM_MACROS] = '{10214, 23408, 28090};

  // Pick the register file that covers the shape in the least area
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_area;
    int unsigned banks;
    int unsigned slices;
    int unsigned area;
    best = 0;
    best_area = 0;
    for (int unsigned macro = 0; macro < NUM_MACROS; macro++) begin
      banks  = (DEPTH + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro];
      slices = (WIDTH + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro];
      area   = banks * slices * MACRO_AREAS[macro];
      if (macro == 0 || area < best_area) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
  localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned NUM_BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned NUM_SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = NUM_SLICES * MACRO_WIDTH;
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + BANK_W;

  logic [WIDE_ADDR_W-1:0] write_addr_wide;
  logic [WIDE_ADDR_W-1:0] read_addr_wide;
  logic [BANK_W-1:0] write_bank;
  logic [BANK_W-1:0] read_bank;
  logic [BANK_W-1:0] read_bank_q;
  logic [PADDED_W-1:0] write_data_padded;
  logic [NUM_BANKS-1:0][PADDED_W-1:0] bank_read_data;
  logic [PADDED_W-1:0] read_data_padded;

  // Split addresses into bank and macro row
  assign write_addr_wide = WIDE_ADDR_W'(write_addr);
  assign read_addr_wide = WIDE_ADDR_W'(read_addr);
  assign write_bank = (NUM_BANKS > 1) ? write_addr_wide[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
  assign read_bank = (NUM_BANKS > 1) ? read_addr_wide[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
  assign write_data_padded = PADDED_W'(write_data);

  // Remember which bank the registered read came from
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_bank_q <= read_bank;
    end
  end

  // Place one macro per bank and slice
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_enable && (write_bank == BANK_W'(bank));
    assign bank_read  = read_enable && (read_bank == BANK_W'(bank));

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
      logic [MACRO_WIDTH-1:0] slice_write_data;
      logic [MACRO_WIDTH-1:0] slice_read_data;

      assign slice_write_data = write_data_padded[slice*MACRO_WIDTH+:MACRO_WIDTH];
      assign bank_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH] = slice_read_data;

      if (MACRO == 0) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (bank_read),
            .raddr_in (read_addr_wide[MACRO_ADDR_W-1:0]),
            .rdata_out(slice_read_data),
            .wen_in   (bank_write),
            .waddr_in (write_addr_wide[MACRO_ADDR_W-1:0]),
            .wdata_in (slice_write_data),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else if (MACRO == 1) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (bank_read),
            .raddr_in (read_addr_wide[MACRO_ADDR_W-1:0]),
            .rdata_out(slice_read_data),
            .wen_in   (bank_write),
            .waddr_in (write_addr_wide[MACRO_ADDR_W-1:0]),
            .wdata_in (slice_write_data),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (bank_read),
            .raddr_in (read_addr_wide[MACRO_ADDR_W-1:0]),
            .rdata_out(slice_read_data),
            .wen_in   (bank_write),
            .waddr_in (write_addr_wide[MACRO_ADDR_W-1:0]),
            .wdata_in (slice_write_data),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  // Select the bank of the read and drop the padding
  assign read_data_padded = bank_read_data[read_bank_q];
  assign read_data = read_data_padded[WIDTH-1:0];

  if (PADDED_W > WIDTH) begin : gen_padding
    logic unused_padding;
    assign unused_padding = ^read_data_padded[PADDED_W-1:WIDTH];
  end

endmodule
