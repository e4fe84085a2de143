// Target read data path and response assembly buffers

module wp_ni_targ_rdata
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned BUFFERS = 8,
    parameter int unsigned RESERVE = 2,
    localparam int unsigned IDX_W = $clog2(ENTRIES),
    localparam int unsigned BIDX_W = $clog2(BUFFERS),
    localparam int unsigned BCOUNT_W = $clog2(BUFFERS + 1)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_live,

    // R channel
    input  logic                  tile_ni_r_valid,
    input  wp_axi_pkg::tgt_r256_t tile_ni_r,
    output logic                  ni_tile_r_ready,

    // Table match of the registered beat
    output logic                                 rsp_valid,
    output logic      [wp_axi_pkg::TGT_ID_W-1:0] rsp_id,
    output logic                                 rsp_last,
    input  logic                                 rsp_hit,
    input  logic      [               IDX_W-1:0] rsp_index,
    input  logic                                 rsp_answered,
    input  ent_info_t                            rsp_info,
    output logic                                 fill_done_valid,
    output logic      [               IDX_W-1:0] fill_done_index,

    // Buffer allocation
    output logic              buf_ready_lat,
    output logic              buf_ready_bulk,
    output logic [BIDX_W-1:0] buf_alloc_index,
    input  logic              buf_alloc_valid,

    // Buffer release, one port per class
    input logic [NUM_CLASSES-1:0]             buf_release_valid,
    input logic [NUM_CLASSES-1:0][BIDX_W-1:0] buf_release_index,

    // Read port shared by the classes, data one cycle after the grant
    input  logic    [NUM_CLASSES-1:0]             buf_read_request,
    output logic    [NUM_CLASSES-1:0]             buf_read_grant,
    input  logic    [NUM_CLASSES-1:0][BIDX_W-1:0] rd_buf,
    input  window_t [NUM_CLASSES-1:0]             rd_flit,
    output logic    [FLIT_DATA_W-1:0]             rd_data,
    output logic    [NUM_CLASSES-1:0][SIDE_W-1:0] rd_codes,

    output logic [BCOUNT_W-1:0] buf_busy_count
);

  localparam int unsigned CODE_W = CHUNK_WORDS * 2;
  localparam int unsigned RAM_DEPTH = BUFFERS * MAX_DATA_FLITS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam logic [CODE_W-1:0] CODES_INIT = {CHUNK_WORDS{wp_axi_pkg::RESP_EXOKAY}};
  localparam logic [SIDE_W-CODE_W-1:0] CODES_UNUSED = {
    ((SIDE_W - CODE_W) / 2) {wp_axi_pkg::RESP_EXOKAY}
  };

  // Beat registered from the R channel
  logic r0_valid_q;
  wp_axi_pkg::tgt_r256_t r0_q;
  logic r_ready_q;
  logic [7:0] beat_q;

  // Matched beat
  logic r1_valid_q;
  logic [IDX_W-1:0] r1_index_q;
  ent_info_t r1_info_q;
  logic [7:0] r1_beat_q;
  logic [FLIT_DATA_W-1:0] r1_data_q;
  logic [1:0] r1_resp_q;
  logic r1_last_q;

  // Placed beat
  logic r2_valid_q;
  logic [IDX_W-1:0] r2_index_q;
  logic [BIDX_W-1:0] r2_buf_q;
  window_t r2_flit_q;
  lanes_t r2_lanes_q;
  logic [FLIT_DATA_W-1:0] r2_data_q;
  logic [1:0] r2_resp_q;
  logic r2_last_q;
  logic r2_first_q;
  logic r2_flit_end_q;
  logic r2_hold_first_q;
  logic r2_wrap_back_q;
  logic fill_done_q;
  chunk_addr_t run_addr_q;

  // Flit and codes being assembled
  logic flit_open_q;
  logic [FLIT_DATA_W-1:0] flit_data_q;
  logic [FLIT_DATA_W-1:0] first_data_q;
  logic [CODE_W-1:0] codes_q;

  // Buffers
  logic [BUFFERS-1:0] buf_busy_q;
  logic [BCOUNT_W-1:0] buf_free_q;
  logic buf_alloc_last_q;
  logic [BUFFERS-1:0] codes_write;
  logic [BUFFERS-1:0][CODE_W-1:0] codes_write_data;
  logic [BUFFERS-1:0][CODE_W-1:0] codes_read_data;

  logic [FLIT_DATA_W-1:0] r2_bit_mask;
  logic [FLIT_DATA_W-1:0] r2_flit_base;
  logic [FLIT_DATA_W-1:0] r2_flit_data;
  logic [CODE_W-1:0] r2_codes;
  chunk_addr_t r1_addr;
  chunk_addr_t r1_next_addr;
  lanes_t r1_lanes;
  window_t r1_flit;
  window_t r1_window0;
  logic r1_flit_end;
  logic r1_wrap_back;
  logic ram_write;
  logic [RAM_ADDR_W-1:0] ram_write_addr;
  logic [FLIT_DATA_W-1:0] ram_write_data;
  logic ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_addr;
  logic [BCOUNT_W-1:0] buf_free_now;
  logic [BCOUNT_W:0] buf_margin;
  logic buf_any_free;
  logic r_fire;
  logic unused_r_id;

  // Take every beat: each read holds its buffer before AR is issued
  assign ni_tile_r_ready = r_ready_q && tile_live;
  assign r_fire = tile_ni_r_valid && ni_tile_r_ready;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      r_ready_q <= 1'b0;
      r0_valid_q <= 1'b0;
      beat_q <= '0;
    end else begin
      r_ready_q  <= tile_live;
      r0_valid_q <= r_fire;
      if (!tile_live) begin
        beat_q <= '0;
      end else if (r0_valid_q) begin
        beat_q <= r0_q.last ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (r_fire) r0_q <= tile_ni_r;
  end

  assign rsp_valid = r0_valid_q;
  assign rsp_id = r0_q.id;
  assign rsp_last = r0_q.last;

  // Keep beats of live entries that have not been answered
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= r0_valid_q && rsp_hit && !rsp_answered;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (r0_valid_q) begin
      r1_index_q <= rsp_index;
      r1_info_q  <= rsp_info;
      r1_beat_q  <= beat_q;
      r1_data_q  <= r0_q.data;
      r1_resp_q  <= r0_q.resp;
      r1_last_q  <= r0_q.last;
    end
  end

  // Place the beat in its data flit
  assign r1_addr = (r1_beat_q == '0) ? r1_info_q.addr : run_addr_q;
  assign r1_next_addr = next_addr(r1_addr, r1_info_q.len, r1_info_q.size, r1_info_q.burst);
  assign r1_lanes = beat_lanes(r1_addr[LANE_W-1:0], r1_info_q.size);
  assign r1_window0 = first_window(r1_info_q.addr, r1_info_q.len, r1_info_q.size, r1_info_q.burst);
  assign r1_flit = beat_flit(
      r1_addr[CHUNK_ADDR_W-1:LANE_W], r1_window0, r1_info_q.burst, r1_beat_q[WINDOW_W-1:0]
  );

  // Find the last beat of each data flit. A WRAP burst that starts inside a flit of a
  // container wider than one flit comes back to that flit with its last beats, so the first
  // visit is held aside and merged into the last one.
  assign r1_flit_end = r1_last_q || (r1_info_q.burst == wp_axi_pkg::BURST_FIXED) ||
      (r1_next_addr[CHUNK_ADDR_W-1:LANE_W] != r1_addr[CHUNK_ADDR_W-1:LANE_W]);
  assign r1_wrap_back = (r1_info_q.burst == wp_axi_pkg::BURST_WRAP) && (wrap_mask(
      r1_info_q.len, r1_info_q.size
  ) >= chunk_addr_t'(FLIT_BYTES)) && (r1_info_q.addr[LANE_W-1:0] != '0);

  // Register the fill done strobe on its own, because r2_valid_q enables the whole merge stage
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      r2_valid_q  <= 1'b0;
      fill_done_q <= 1'b0;
      run_addr_q  <= '0;
    end else begin
      r2_valid_q  <= r1_valid_q;
      fill_done_q <= r1_valid_q && r1_last_q;
      if (r1_valid_q) begin
        run_addr_q <= r1_next_addr;
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (r1_valid_q) begin
      r2_index_q <= r1_index_q;
      r2_buf_q <= BIDX_W'(r1_info_q.buf_idx);
      r2_flit_q <= r1_flit;
      r2_lanes_q <= r1_lanes;
      r2_data_q <= r1_data_q;
      r2_resp_q <= r1_resp_q;
      r2_last_q <= r1_last_q;
      r2_first_q <= (r1_beat_q == '0);
      r2_flit_end_q <= r1_flit_end;
      r2_hold_first_q <= r1_wrap_back && r1_flit_end && !r1_last_q &&
          (r1_addr[CHUNK_ADDR_W-1:LANE_W] == r1_info_q.addr[CHUNK_ADDR_W-1:LANE_W]);
      r2_wrap_back_q <= r1_wrap_back;
    end
  end

  assign fill_done_valid = fill_done_q;
  assign fill_done_index = r2_index_q;

  // Merge each beat's lanes into its flit, which starts from zero, so lanes that no beat
  // touched leave as zero
  always_comb begin
    for (int unsigned lane = 0; lane < FLIT_BYTES; lane++) begin
      r2_bit_mask[lane*8+:8] = {8{r2_lanes_q[lane]}};
    end
  end

  assign r2_flit_base = (flit_open_q && !r2_first_q) ? flit_data_q : '0;
  assign r2_flit_data = (r2_flit_base & ~r2_bit_mask) | (r2_data_q & r2_bit_mask);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      flit_open_q <= 1'b0;
    end else if (r2_valid_q) begin
      flit_open_q <= !r2_flit_end_q;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (r2_valid_q) begin
      flit_data_q <= r2_flit_data;
    end
    if (r2_valid_q && r2_hold_first_q) begin
      first_data_q <= r2_flit_data;
    end
  end

  // Write each finished flit, with the held first visit of a WRAP burst
  assign ram_write = r2_valid_q && r2_flit_end_q && !r2_hold_first_q;
  assign ram_write_addr = {r2_buf_q, r2_flit_q};
  assign ram_write_data = (r2_wrap_back_q && r2_last_q) ? (r2_flit_data | first_data_q) :
      r2_flit_data;

  // Merge each beat's code into the words it touches
  always_comb begin
    r2_codes = r2_first_q ? CODES_INIT : codes_q;
    for (int unsigned flit = 0; flit < MAX_DATA_FLITS; flit++) begin
      for (int unsigned word = 0; word < FLIT_WORDS; word++) begin
        if (r2_flit_q == WINDOW_W'(flit) && r2_lanes_q[word*4+:4] != '0) begin
          r2_codes[(flit*FLIT_WORDS+word)*2+:2] =
              resp_merge(r2_codes[(flit*FLIT_WORDS+word)*2+:2], r2_resp_q);
        end
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (r2_valid_q) codes_q <= r2_codes;
  end

  // Store the codes of a read with its last beat
  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : gen_codes
    assign codes_write[buffer] = fill_done_q && (r2_buf_q == BIDX_W'(buffer));
    assign codes_write_data[buffer] = r2_codes;
  end

  wp_reg_array #(
      .DEPTH(BUFFERS),
      .WIDTH(CODE_W)
  ) u_codes (
      .clk         (clk_noc),
      .write_enable(codes_write),
      .write_data  (codes_write_data),
      .read_data   (codes_read_data)
  );

  // Allocate the lowest free buffer
  always_comb begin
    buf_alloc_index = '0;
    buf_any_free = 1'b0;
    buf_free_now = '0;
    for (int buffer = BUFFERS - 1; buffer >= 0; buffer--) begin
      if (!buf_busy_q[buffer]) begin
        buf_alloc_index = BIDX_W'(buffer);
        buf_any_free = 1'b1;
      end
      buf_free_now = buf_free_now + BCOUNT_W'(!buf_busy_q[buffer]);
    end
  end

  // Hold back buffers for the latency class; the count lags one allocation
  assign buf_margin = {1'b0, buf_free_q} - (BCOUNT_W + 1)'(buf_alloc_last_q);
  assign buf_ready_lat = buf_any_free;
  assign buf_ready_bulk = buf_any_free && (buf_margin > (BCOUNT_W + 1)'(RESERVE));

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      buf_busy_q <= '0;
      buf_free_q <= BCOUNT_W'(BUFFERS);
      buf_alloc_last_q <= 1'b0;
    end else begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        if (buf_alloc_valid && buf_alloc_index == BIDX_W'(buffer)) begin
          buf_busy_q[buffer] <= 1'b1;
        end else if ((buf_release_valid[0] && buf_release_index[0] == BIDX_W'(buffer)) ||
                     (buf_release_valid[1] && buf_release_index[1] == BIDX_W'(buffer))) begin
          buf_busy_q[buffer] <= 1'b0;
        end
      end
      buf_free_q <= buf_free_now;
      buf_alloc_last_q <= buf_alloc_valid;
    end
  end

  assign buf_busy_count = BCOUNT_W'(BUFFERS) - buf_free_q;

  // Share the read port between the classes in turn
  wp_rr_arbiter #(
      .NUM_REQ(NUM_CLASSES)
  ) u_read_arb (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (buf_read_request),
      .advance(1'b1),
      .grant  (buf_read_grant)
  );

  always_comb begin
    ram_read = 1'b0;
    ram_read_addr = '0;
    for (int unsigned port = 0; port < NUM_CLASSES; port++) begin
      if (buf_read_grant[port]) begin
        ram_read = 1'b1;
        ram_read_addr = {rd_buf[port], rd_flit[port]};
      end
    end
  end

  wp_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(FLIT_DATA_W)
  ) u_data (
      .clk         (clk_noc),
      .write_enable(ram_write),
      .write_addr  (ram_write_addr),
      .write_data  (ram_write_data),
      .read_enable (ram_read),
      .read_addr   (ram_read_addr),
      .read_data   (rd_data)
  );

  // Codes of each class's packet
  for (genvar port = 0; port < NUM_CLASSES; port++) begin : gen_codes_read
    assign rd_codes[port] = {CODES_UNUSED, codes_read_data[rd_buf[port]]};
  end

  assign unused_r_id = ^r1_info_q.rsp;

endmodule
