// ASAP7 one-port RAM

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

  // One-port RAMs of the platform, in order: 64 x 21, 64 x 25, 64 x 28, 64 x 256, 128 x 64, 256 x 32, 256 x 34, 256 x 256, 2048 x 39
  localparam int unsigned NUM_MACROS = 9;
  localparam int unsigned MACRO_DEPTHS[NUM_MACROS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MACRO_WIDTHS[NUM_MACROS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned MACRO_AREAS[NUM_MACROS] = '{
      6171,
      7866,
      8778,
      155610,
      36115,
      35112,
      37506,
      279300,
      338698
  };

  // Pick the macro that covers the shape in the least area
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

  logic [WIDE_ADDR_W-1:0] addr_wide;
  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] read_bank_q;
  logic [PADDED_W-1:0] write_data_padded;
  logic [NUM_BANKS-1:0][PADDED_W-1:0] bank_read_data;
  logic [PADDED_W-1:0] read_data_padded;

  // Split the address into bank and macro row
  assign addr_wide = WIDE_ADDR_W'(addr);
  assign bank = (NUM_BANKS > 1) ? addr_wide[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
  assign write_data_padded = PADDED_W'(write_data);

  // Remember which bank the registered read came from
  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_bank_q <= bank;
    end
  end

  // Place one macro per bank and slice, enabling only the addressed bank
  for (genvar bank_index = 0; bank_index < NUM_BANKS; bank_index++) begin : gen_bank
    logic bank_enable;

    assign bank_enable = enable && (bank == BANK_W'(bank_index));

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
      logic [MACRO_WIDTH-1:0] slice_write_data;
      logic [MACRO_WIDTH-1:0] slice_read_data;

      assign slice_write_data = write_data_padded[slice*MACRO_WIDTH+:MACRO_WIDTH];
      assign bank_read_data[bank_index][slice*MACRO_WIDTH+:MACRO_WIDTH] = slice_read_data;

      if (MACRO == 0) begin : gen_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 1) begin : gen_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 2) begin : gen_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 3) begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 4) begin : gen_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 5) begin : gen_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 6) begin : gen_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else if (MACRO == 7) begin : gen_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
        );
      end else begin : gen_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (bank_enable),
            .we_in  (write),
            .addr_in(addr_wide[MACRO_ADDR_W-1:0]),
            .wd_in  (slice_write_data),
            .rd_out (slice_read_data)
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
