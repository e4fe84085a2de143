// Target network interface definitions

package wp_ni_targ_pkg;

  import wp_pkg::*;

  localparam int unsigned CHUNK_ADDR_W = $clog2(CHUNK_BYTES);
  localparam int unsigned WINDOW_W = $clog2(MAX_DATA_FLITS);
  localparam int unsigned LANE_W = $clog2(FLIT_BYTES);
  localparam int unsigned BUF_W = 6;
  localparam int unsigned WB_SLOTS = 2;
  localparam int unsigned SLOT_W = $clog2(WB_SLOTS);

  typedef logic [CHUNK_ADDR_W-1:0] chunk_addr_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [FLIT_BYTES-1:0] lanes_t;

  // What a response head needs
  typedef struct packed {
    logic write;
    node_t src;
    logic [INI_ID_W-1:0] axi_id;
    logic [TAG_W-1:0] tag;
    logic [URGENCY_W-1:0] urgency;
    logic [DATA_FLITS_W-1:0] data_flits;
  } rsp_info_t;

  // Request kept from the head flit: its response and its AXI address beat
  typedef struct packed {
    rsp_info_t rsp;
    wp_axi_pkg::tgt_ax_t ax;
  } req_t;

  // Tracking table entry contents
  typedef struct packed {
    rsp_info_t rsp;
    logic [BUF_W-1:0] buf_idx;
    chunk_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } ent_info_t;

  // Write beat job, in AW order
  typedef struct packed {
    logic bulk;
    logic [SLOT_W-1:0] slot;
    chunk_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } wjob_t;

  // Severity rank: DECERR, SLVERR, OKAY, EXOKAY
  function automatic logic [1:0] resp_rank(logic [1:0] resp);
    case (resp)
      wp_axi_pkg::RESP_DECERR: return 2'd3;
      wp_axi_pkg::RESP_SLVERR: return 2'd2;
      wp_axi_pkg::RESP_OKAY:   return 2'd1;
      default:                 return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] resp_merge(logic [1:0] left, logic [1:0] right);
    return (resp_rank(left) >= resp_rank(right)) ? left : right;
  endfunction

  // Bytes minus one of a WRAP container
  function automatic chunk_addr_t wrap_mask(logic [7:0] len, logic [2:0] size);
    logic [12:0] bytes;
    bytes = ({5'd0, len} + 13'd1) << size;
    return chunk_addr_t'(bytes - 13'd1);
  endfunction

  // Window of the first data flit
  function automatic window_t first_window(chunk_addr_t addr, logic [7:0] len, logic [2:0] size,
                                           logic [1:0] burst);
    return window_t
        '(((burst == wp_axi_pkg::BURST_WRAP) ? (addr & ~wrap_mask(len, size)) : addr) >> LANE_W);
  endfunction

  // Data flits of a chunk
  function automatic logic [DATA_FLITS_W-1:0] chunk_flits(chunk_addr_t addr, logic [7:0] len,
                                                          logic [2:0] size, logic [1:0] burst);
    chunk_addr_t size_mask;
    size_mask = (chunk_addr_t'(1) << size) - 1'b1;
    case (burst)
      wp_axi_pkg::BURST_FIXED: return DATA_FLITS_W'(len) + 1'b1;
      wp_axi_pkg::BURST_WRAP:  return DATA_FLITS_W'(wrap_mask(len, size) >> LANE_W) + 1'b1;
      default: begin
        return DATA_FLITS_W'(window_t'(((addr & ~size_mask) + wrap_mask(len, size)) >> LANE_W) -
                             window_t'(addr >> LANE_W)) + 1'b1;
      end
    endcase
  endfunction

  // Address of the beat after this one
  function automatic chunk_addr_t next_addr(chunk_addr_t addr, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] burst);
    chunk_addr_t step;
    chunk_addr_t aligned;
    chunk_addr_t mask;
    step = chunk_addr_t'(1) << size;
    aligned = addr & ~(step - 1'b1);
    mask = wrap_mask(len, size);
    case (burst)
      wp_axi_pkg::BURST_FIXED: return addr;
      wp_axi_pkg::BURST_WRAP:  return (addr & ~mask) | ((aligned + step) & mask);
      default:                 return aligned + step;
    endcase
  endfunction

  // Byte lanes of one beat
  function automatic lanes_t beat_lanes(logic [LANE_W-1:0] lane, logic [2:0] size);
    lanes_t container;
    lanes_t from_start;
    container = lanes_t'(((33'd1 << (33'd1 << size)) - 33'd1) <<
                         (lane & ~((LANE_W'(1) << size) - 1'b1)));
    from_start = ~((lanes_t'(1) << lane) - 1'b1);
    return container & from_start;
  endfunction

  // Data flit of one beat: by address, or by beat for FIXED
  function automatic window_t beat_flit(window_t window, window_t window0, logic [1:0] burst,
                                        window_t beat);
    return (burst == wp_axi_pkg::BURST_FIXED) ? beat : window - window0;
  endfunction

endpackage
