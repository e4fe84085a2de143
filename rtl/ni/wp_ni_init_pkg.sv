// Initiator interface types

package wp_ni_init_pkg;

  import wp_pkg::*;

  // Table, slot and RAM sizes
  localparam int unsigned RD_ENTRIES = 64;
  localparam int unsigned RD_IDX_W = 6;
  localparam int unsigned WR_ENTRIES = 32;
  localparam int unsigned WR_IDX_W = 5;
  localparam int unsigned NUM_SLOTS = 64;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned FLIT_IDX_W = 2;
  localparam int unsigned RAM_DEPTH = NUM_SLOTS * MAX_DATA_FLITS;
  localparam int unsigned RAM_ADDR_W = SLOT_W + FLIT_IDX_W;
  localparam int unsigned CODES_W = MAX_DATA_FLITS * FLIT_WORDS * 2;
  localparam int unsigned FLIT_CODES_W = FLIT_WORDS * 2;

  // Address and beat widths
  localparam int unsigned WINDOW_W = 7;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned BEATS_W = 9;
  localparam int unsigned CHUNK_BEATS_W = 8;
  localparam int unsigned CHUNKS_W = 6;
  localparam int unsigned PAGE_WINDOWS_W = PAGE_SHIFT - WINDOW_W;

  typedef logic [RD_IDX_W-1:0] rd_idx_t;
  typedef logic [WR_IDX_W-1:0] wr_idx_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WINDOW_W-1:0] offset_t;
  typedef logic [FLIT_IDX_W-1:0] flit_idx_t;
  typedef logic [1:0] rank_t;

  typedef enum logic [1:0] {
    MODE_INCR  = 2'd0,
    MODE_WRAP  = 2'd1,
    MODE_FIXED = 2'd2
  } chunk_mode_e;

  // Accepted request after decode and class selection
  typedef struct packed {
    wp_axi_pkg::ini_ax_t ax;
    traffic_class_e tclass;
    logic decode_err;
    node_t dst;
  } req_t;

  // Walk over the beats of one chunk, offsets within its 128-byte window
  typedef struct packed {
    offset_t start;
    flit_idx_t first_window;
    logic [CHUNK_BEATS_W-1:0] beats;
    logic [2:0] size;
    chunk_mode_e mode;
    offset_t wrap_mask;
  } beat_plan_t;

  // Walk over the chunks of one burst
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [BEATS_W-1:0] remaining;
    logic [2:0] size;
    chunk_mode_e mode;
    logic [PAGE_WINDOWS_W-1:0] window_mask;
    offset_t wrap_mask;
  } burst_walk_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [1:0] burst;
    logic [7:0] len;
    logic [DATA_FLITS_W-1:0] data_flits;
    beat_plan_t plan;
    logic last;
    burst_walk_t next;
  } chunk_t;

  // Read chunk waiting for injection
  typedef struct packed {
    slot_t slot;
    rd_idx_t entry;
    logic last;
    logic decode_err;
    node_t dst;
    wp_axi_pkg::ini_ax_t ax;
    logic [DATA_FLITS_W-1:0] data_flits;
  } rd_chunk_t;

  // Write chunk held in the write buffer
  typedef struct packed {
    wr_idx_t entry;
    traffic_class_e tclass;
    logic decode_err;
    node_t dst;
    wp_axi_pkg::ini_ax_t ax;
    logic [DATA_FLITS_W-1:0] data_flits;
  } wr_chunk_t;

  // Slot contents needed by the R path
  typedef struct packed {
    beat_plan_t plan;
    logic last;
    slot_t next;
  } slot_desc_t;

  // Response severity: DECERR 3, SLVERR 2, OKAY 1, EXOKAY 0 (the mapping is its own inverse)
  function automatic rank_t resp_rank(logic [1:0] resp);
    return {resp[1], ~(resp[1] ^ resp[0])};
  endfunction

  function automatic logic [1:0] rank_resp(rank_t rank);
    return {rank[1], ~(rank[1] ^ rank[0])};
  endfunction

  function automatic rank_t rank_max(rank_t a, rank_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic offset_t size_mask(logic [2:0] size);
    return offset_t'((8'd1 << size) - 8'd1);
  endfunction

  // First chunk walk of a burst
  function automatic burst_walk_t burst_walk_init(logic [ADDR_W-1:0] addr, logic [7:0] len,
                                                  logic [2:0] size, logic [1:0] burst);
    burst_walk_t walk;
    logic [13:0] total;
    total = (14'(len) + 14'd1) << size;
    walk.addr = addr;
    walk.remaining = 9'(len) + 9'd1;
    walk.size = size;
    walk.window_mask = '1;
    walk.wrap_mask = '0;
    if (burst == wp_axi_pkg::BURST_FIXED) begin
      walk.mode = MODE_FIXED;
    end else if (burst == wp_axi_pkg::BURST_WRAP && total <= 14'd128) begin
      walk.mode = MODE_WRAP;
      walk.wrap_mask = offset_t'(total - 14'd1);
    end else begin
      walk.mode = MODE_INCR;
      if (burst == wp_axi_pkg::BURST_WRAP) begin
        walk.window_mask = PAGE_WINDOWS_W'((total >> WINDOW_W) - 14'd1);
      end
    end
    return walk;
  endfunction

  // Number of chunks of a burst
  function automatic logic [CHUNKS_W-1:0] burst_chunks(
      logic [PAGE_SHIFT-1:0] offset, logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    logic [13:0] total;
    logic [12:0] aligned;
    logic [CHUNKS_W-1:0] last_window;
    total = (14'(len) + 14'd1) << size;
    aligned = {1'b0, offset & ~PAGE_SHIFT'(size_mask(size))};
    last_window = CHUNKS_W'((aligned + 13'(total) - 13'd1) >> WINDOW_W);
    if (burst == wp_axi_pkg::BURST_FIXED) begin
      return CHUNKS_W'(len[7:2]) + CHUNKS_W'(1);
    end else if (burst == wp_axi_pkg::BURST_WRAP) begin
      if (total <= 14'd128) return CHUNKS_W'(1);
      return CHUNKS_W'(total >> WINDOW_W) + CHUNKS_W'(offset[WINDOW_W-1:0] != '0);
    end
    return last_window - CHUNKS_W'(offset[PAGE_SHIFT-1:WINDOW_W]) + CHUNKS_W'(1);
  endfunction

  // Next chunk of a burst walk
  function automatic chunk_t chunk_of(burst_walk_t walk);
    chunk_t chunk;
    offset_t start;
    offset_t aligned;
    logic [7:0] room;
    flit_idx_t end_window;
    logic [CHUNK_BEATS_W-1:0] beats;
    logic [PAGE_WINDOWS_W-1:0] window;
    logic [PAGE_WINDOWS_W-1:0] window_next;
    start = walk.addr[WINDOW_W-1:0];
    aligned = start & ~size_mask(walk.size);
    room = (8'd128 - 8'(aligned)) >> walk.size;
    window = walk.addr[PAGE_SHIFT-1:WINDOW_W];
    window_next = (window & ~walk.window_mask) | ((window + 1'b1) & walk.window_mask);
    chunk.next = walk;
    chunk.plan.start = start;
    chunk.plan.size = walk.size;
    chunk.plan.mode = walk.mode;
    chunk.plan.wrap_mask = walk.wrap_mask;
    chunk.addr = walk.addr;
    case (walk.mode)
      MODE_FIXED: begin
        beats = (walk.remaining > 9'd4) ? 8'd4 : 8'(walk.remaining);
        chunk.burst = wp_axi_pkg::BURST_FIXED;
        chunk.data_flits = DATA_FLITS_W'(beats);
        chunk.plan.first_window = start[6:5];
      end
      MODE_WRAP: begin
        beats = 8'(walk.remaining);
        chunk.burst = wp_axi_pkg::BURST_WRAP;
        chunk.data_flits = DATA_FLITS_W'(walk.wrap_mask[6:5]) + DATA_FLITS_W'(1);
        chunk.plan.first_window = start[6:5] & ~walk.wrap_mask[6:5];
      end
      default: begin
        beats = (walk.remaining > 9'(room)) ? room : 8'(walk.remaining);
        end_window = flit_idx_t'((8'(aligned) + 8'(beats << walk.size) - 8'd1) >> LANE_W);
        chunk.burst = wp_axi_pkg::BURST_INCR;
        chunk.data_flits = DATA_FLITS_W'(end_window - start[6:5]) + DATA_FLITS_W'(1);
        chunk.plan.first_window = start[6:5];
        chunk.next.addr = {walk.addr[ADDR_W-1:PAGE_SHIFT], window_next, offset_t'(0)};
      end
    endcase
    chunk.plan.beats = beats;
    chunk.len = beats - 8'd1;
    chunk.last = (walk.remaining == 9'(beats));
    chunk.next.remaining = walk.remaining - 9'(beats);
    return chunk;
  endfunction

  // Offset of the beat after the one at offset
  function automatic offset_t beat_next(logic [2:0] size, chunk_mode_e mode, offset_t wrap_mask,
                                        offset_t offset);
    offset_t step;
    step = (offset & ~size_mask(size)) + size_mask(size) + 1'b1;
    case (mode)
      MODE_FIXED: return offset;
      MODE_WRAP: return (offset & ~wrap_mask) | (step & wrap_mask);
      default: return step;
    endcase
  endfunction

  // Data flit that holds a beat
  function automatic flit_idx_t beat_flit(chunk_mode_e mode, flit_idx_t first_window,
                                          flit_idx_t window, flit_idx_t beat);
    if (mode == MODE_FIXED) return beat;
    return window - first_window;
  endfunction

  // Byte lanes of a beat
  function automatic logic [FLIT_BYTES-1:0] beat_lanes(logic [2:0] size, logic [LANE_W-1:0] low);
    logic [LANE_W-1:0] high;
    high = low | LANE_W'(size_mask(size));
    return ({FLIT_BYTES{1'b1}} << low) & ({FLIT_BYTES{1'b1}} >> (LANE_W'(FLIT_BYTES - 1) - high));
  endfunction

  // Lowest set bit of a 64-bit vector
  function automatic logic [6:0] first_set(logic [63:0] vector);
    logic [6:0] result;
    result = '0;
    for (int i = 63; i >= 0; i--) begin
      if (vector[i]) result = {1'b1, 6'(i)};
    end
    return result;
  endfunction

  function automatic logic [5:0] onehot_index(logic [63:0] vector);
    logic [5:0] result;
    result = '0;
    for (int i = 0; i < 64; i++) begin
      if (vector[i]) result = result | 6'(i);
    end
    return result;
  endfunction

endpackage
