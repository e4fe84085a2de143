// Width converter definitions

package wp_axi_dwc_pkg;

  // Byte offset within one 256-bit beat
  localparam int unsigned LANE_ADDR_W = 5;
  localparam int unsigned NARROW_SIZE = 3;
  localparam int unsigned NUM_LANES = wp_axi_pkg::WIDE_DATA_W / wp_axi_pkg::NARROW_DATA_W;
  localparam int unsigned LANE_W = $clog2(NUM_LANES);

  typedef logic [LANE_ADDR_W-1:0] lane_addr_t;

  // Beat sequence of one burst, reduced to what lane steering needs
  typedef struct packed {
    lane_addr_t addr;
    logic [2:0] size;
    logic [7:0] len;
    logic [1:0] burst;
  } beat_seq_t;

  // Address of the next beat, modulo one 256-bit beat
  function automatic lane_addr_t next_beat_addr(logic [2:0] size, logic [7:0] len,
                                                logic [1:0] burst, lane_addr_t addr);
    logic [11:0] container;
    lane_addr_t step;
    lane_addr_t aligned;
    lane_addr_t wrap_mask;
    step = lane_addr_t'(1) << size;
    aligned = addr & ~(step - 1'b1);
    container = {4'd0, len} + 12'd1;
    container = container << size;
    // Containers of 32 bytes or more wrap outside the lane offset
    wrap_mask = (container >= 12'd32) ? '1 : lane_addr_t'(container - 1'b1);
    case (burst)
      wp_axi_pkg::BURST_FIXED: return addr;
      wp_axi_pkg::BURST_WRAP:  return (addr & ~wrap_mask) | ((aligned + step) & wrap_mask);
      default:                 return aligned + step;
    endcase
  endfunction

  // Most severe response first: DECERR, SLVERR, OKAY, EXOKAY
  function automatic logic [1:0] resp_rank(logic [1:0] resp);
    case (resp)
      wp_axi_pkg::RESP_DECERR: return 2'd3;
      wp_axi_pkg::RESP_SLVERR: return 2'd2;
      wp_axi_pkg::RESP_OKAY:   return 2'd1;
      default:                 return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] resp_merge(logic [1:0] first, logic [1:0] second);
    return (resp_rank(second) > resp_rank(first)) ? second : first;
  endfunction

  // Steering state of one burst on the 64-bit side
  typedef struct packed {
    beat_seq_t seq;
    logic [2:0] wide_size;
    logic split;
  } steer_t;

  // A FIXED burst wider than 64 bits becomes one INCR burst per beat
  function automatic logic is_split(logic [2:0] size, logic [1:0] burst);
    return (size > 3'(NARROW_SIZE)) && (burst == wp_axi_pkg::BURST_FIXED);
  endfunction

  // 64-bit bursts issued for one 256-bit burst
  function automatic logic [8:0] split_count(logic [2:0] size, logic [7:0] len, logic [1:0] burst);
    return is_split(size, burst) ? {1'b0, len} + 9'd1 : 9'd1;
  endfunction

  // Recompute size, length and burst type for the 64-bit subordinate
  function automatic logic [2:0] narrow_size(logic [2:0] size);
    return (size > 3'(NARROW_SIZE)) ? 3'(NARROW_SIZE) : size;
  endfunction

  function automatic logic [1:0] narrow_burst(logic [2:0] size, logic [1:0] burst);
    return is_split(size, burst) ? wp_axi_pkg::BURST_INCR : burst;
  endfunction

  function automatic logic [7:0] narrow_len(logic [LANE_W-1:0] lane, logic [2:0] size,
                                            logic [7:0] len, logic [1:0] burst);
    logic [ 2:0] ratio_shift;
    logic [ 1:0] lane_mask;
    logic [11:0] start_lane;
    logic [11:0] beats;
    if (size <= 3'(NARROW_SIZE)) begin
      return len;
    end
    ratio_shift = size - 3'(NARROW_SIZE);
    lane_mask   = 2'((3'd1 << ratio_shift) - 1'b1);
    start_lane  = {10'd0, lane & lane_mask};
    case (burst)
      wp_axi_pkg::BURST_FIXED: beats = (12'd1 << ratio_shift) - start_lane;
      wp_axi_pkg::BURST_WRAP:  beats = ({4'd0, len} + 12'd1) << ratio_shift;
      default:                 beats = (({4'd0, len} + 12'd1) << ratio_shift) - start_lane;
    endcase
    return 8'(beats - 1'b1);
  endfunction

  function automatic wp_axi_pkg::tgt_ax_t narrow_ax(wp_axi_pkg::tgt_ax_t ax);
    wp_axi_pkg::tgt_ax_t result;
    result = ax;
    result.size = narrow_size(ax.size);
    result.len = narrow_len(ax.addr[LANE_ADDR_W-1:NARROW_SIZE], ax.size, ax.len, ax.burst);
    result.burst = narrow_burst(ax.size, ax.burst);
    return result;
  endfunction

  function automatic steer_t steer_of(lane_addr_t addr, logic [2:0] size, logic [7:0] len,
                                      logic [1:0] burst);
    steer_t result;
    result.seq.addr = addr;
    result.seq.size = narrow_size(size);
    result.seq.len = narrow_len(addr[LANE_ADDR_W-1:NARROW_SIZE], size, len, burst);
    result.seq.burst = narrow_burst(size, burst);
    result.wide_size = size;
    result.split = is_split(size, burst);
    return result;
  endfunction

  // Last 64-bit beat inside the current 256-bit beat
  function automatic logic ends_wide_beat(logic [2:0] wide_size, lane_addr_t addr);
    lane_addr_t mask;
    if (wide_size <= 3'(NARROW_SIZE)) begin
      return 1'b1;
    end
    mask = lane_addr_t'((6'd1 << wide_size) - 1'b1) & ~lane_addr_t'(7);
    return (addr & mask) == mask;
  endfunction

endpackage
