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

    // Read ports, one per class
    input  logic    [NUM_CLASSES-1:0][     BIDX_W-1:0] rd_buf,
    input  window_t [NUM_CLASSES-1:0]                  rd_flit,
    output logic    [NUM_CLASSES-1:0][FLIT_DATA_W-1:0] rd_data,
    output logic    [NUM_CLASSES-1:0][     SIDE_W-1:0] rd_codes,

    output logic [BCOUNT_W-1:0] buf_busy_count
);

  localparam logic [SIDE_W-1:0] CODES_INIT = {(SIDE_W / 2) {wp_axi_pkg::RESP_EXOKAY}};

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
  chunk_addr_t run_addr_q;

  // Buffers
  logic [BUFFERS-1:0] buf_busy_q;
  logic [FLIT_DATA_W-1:0] buf_data_q[BUFFERS][MAX_DATA_FLITS];
  logic [SIDE_W-1:0] buf_codes_q[BUFFERS];
  logic [BCOUNT_W-1:0] buf_free_q;
  logic buf_alloc_last_q;

  logic [FLIT_DATA_W-1:0] r2_bit_mask;
  chunk_addr_t r1_addr;
  lanes_t r1_lanes;
  window_t r1_flit;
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
  assign r1_lanes = beat_lanes(r1_addr[LANE_W-1:0], r1_info_q.size);
  assign r1_flit = beat_flit(
      r1_addr[CHUNK_ADDR_W-1:LANE_W],
      first_window(
          r1_info_q.addr, r1_info_q.len, r1_info_q.size, r1_info_q.burst
      ),
      r1_info_q.burst,
      r1_beat_q[WINDOW_W-1:0]
  );

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      r2_valid_q <= 1'b0;
      run_addr_q <= '0;
    end else begin
      r2_valid_q <= r1_valid_q;
      if (r1_valid_q) begin
        run_addr_q <= next_addr(r1_addr, r1_info_q.len, r1_info_q.size, r1_info_q.burst);
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    if (r1_valid_q) begin
      r2_index_q <= r1_index_q;
      r2_buf_q   <= BIDX_W'(r1_info_q.buf_idx);
      r2_flit_q  <= r1_flit;
      r2_lanes_q <= r1_lanes;
      r2_data_q  <= r1_data_q;
      r2_resp_q  <= r1_resp_q;
      r2_last_q  <= r1_last_q;
    end
  end

  assign fill_done_valid = r2_valid_q && r2_last_q;
  assign fill_done_index = r2_index_q;

  // Clear a buffer when it is allocated, then write each beat's lanes and merge its code into
  // the words it touches, so lanes that no beat touched leave as zero
  always_comb begin
    for (int unsigned lane = 0; lane < FLIT_BYTES; lane++) begin
      r2_bit_mask[lane*8+:8] = {8{r2_lanes_q[lane]}};
    end
  end

  always_ff @(posedge clk_noc) begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int unsigned flit = 0; flit < MAX_DATA_FLITS; flit++) begin
        if (buf_alloc_valid && buf_alloc_index == BIDX_W'(buffer)) begin
          buf_data_q[buffer][flit] <= '0;
        end else if (r2_valid_q && r2_buf_q == BIDX_W'(buffer) && r2_flit_q == WINDOW_W'(flit)) begin
          buf_data_q[buffer][flit] <= (buf_data_q[buffer][flit] & ~r2_bit_mask) |
              (r2_data_q & r2_bit_mask);
        end
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      if (buf_alloc_valid && buf_alloc_index == BIDX_W'(buffer)) begin
        buf_codes_q[buffer] <= CODES_INIT;
      end else begin
        for (int unsigned flit = 0; flit < MAX_DATA_FLITS; flit++) begin
          for (int unsigned word = 0; word < FLIT_WORDS; word++) begin
            if (r2_valid_q && r2_buf_q == BIDX_W'(buffer) && r2_flit_q == WINDOW_W'(flit) &&
                r2_lanes_q[word*4+:4] != '0) begin
              buf_codes_q[buffer][(flit*FLIT_WORDS+word)*2+:2] <=
                  resp_merge(buf_codes_q[buffer][(flit*FLIT_WORDS+word)*2+:2], r2_resp_q);
            end
          end
        end
      end
    end
  end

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

  // Read ports
  always_comb begin
    for (int unsigned port = 0; port < NUM_CLASSES; port++) begin
      rd_data[port]  = buf_data_q[rd_buf[port]][rd_flit[port]];
      rd_codes[port] = buf_codes_q[rd_buf[port]];
    end
  end

  assign unused_r_id = ^r1_info_q.rsp;

endmodule
