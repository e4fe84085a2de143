// Width converter testbench

module tb_dwc;

  import wp_axi_pkg::*;

  localparam int unsigned ROUNDS = 6;
  localparam int unsigned BURSTS = 40;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam longint unsigned UP_BASE = 64'h50_0000_0000;
  localparam longint unsigned DOWN_BASE = 64'h50_0100_0000;

  typedef enum int {
    CASE_UP_WRITE,
    CASE_UP_READ,
    CASE_DOWN_WRITE,
    CASE_DOWN_READ,
    CASE_RESET,
    NUM_CASES
  } case_e;

  typedef struct {
    longint unsigned addr;
    int size;
    int len;
    logic [1:0] burst;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  int errors[NUM_CASES];
  int checked[NUM_CASES];

  ini64_req_t tile_dwc_ini_req;
  ini64_rsp_t dwc_tile_ini_rsp;
  ini256_req_t dwc_ni_ini_req;
  ini256_rsp_t ni_dwc_ini_rsp;
  tgt256_req_t ni_dwc_tgt_req;
  tgt256_rsp_t dwc_ni_tgt_rsp;
  tgt64_req_t dwc_tile_tgt_req;
  tgt64_rsp_t tile_dwc_tgt_rsp;

  wp_axi_dwc u_dut (
      .clk_noc         (clk),
      .rst_ini_n       (rst_n),
      .rst_tgt_n       (rst_n),
      .tile_dwc_ini_req(tile_dwc_ini_req),
      .dwc_tile_ini_rsp(dwc_tile_ini_rsp),
      .dwc_ni_ini_req  (dwc_ni_ini_req),
      .ni_dwc_ini_rsp  (ni_dwc_ini_rsp),
      .ni_dwc_tgt_req  (ni_dwc_tgt_req),
      .dwc_ni_tgt_rsp  (dwc_ni_tgt_rsp),
      .dwc_tile_tgt_req(dwc_tile_tgt_req),
      .tile_dwc_tgt_rsp(tile_dwc_tgt_rsp)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4 burst arithmetic, written from the protocol rules
  function automatic longint unsigned beat_address(burst_t b, int beat);
    longint unsigned bytes = 64'd1 << b.size;
    longint unsigned aligned = b.addr & ~(bytes - 1);
    longint unsigned container;
    longint unsigned base;
    if (b.burst == BURST_FIXED) return b.addr;
    if (b.burst == BURST_WRAP) begin
      container = bytes * longint'(b.len + 1);
      base = b.addr & ~(container - 1);
      return base + ((aligned - base + bytes * longint'(beat)) % container);
    end
    return (beat == 0) ? b.addr : aligned + bytes * longint'(beat);
  endfunction

  // Bytes from the beat address up to the next size boundary
  function automatic longint unsigned beat_end(burst_t b, int beat);
    longint unsigned bytes = 64'd1 << b.size;
    return (beat_address(b, beat) & ~(bytes - 1)) + bytes;
  endfunction

  function automatic int rank(logic [1:0] resp);
    case (resp)
      RESP_DECERR: return 3;
      RESP_SLVERR: return 2;
      RESP_OKAY: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    return (rank(b) > rank(a)) ? b : a;
  endfunction

  function automatic logic [1:0] random_resp();
    int pick = $urandom_range(0, 9);
    if (pick < 6) return RESP_OKAY;
    if (pick < 8) return RESP_SLVERR;
    if (pick < 9) return RESP_EXOKAY;
    return RESP_DECERR;
  endfunction

  function automatic logic chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Byte memories: reference and what the subordinate models saw
  logic [7:0] up_ref  [longint unsigned];
  logic [7:0] up_sub  [longint unsigned];
  logic [7:0] down_ref[longint unsigned];
  logic [7:0] down_sub[longint unsigned];

  function automatic logic [7:0] fill_byte(longint unsigned addr);
    return 8'(addr * 37 + (addr >> 8) * 11 + 5);
  endfunction

  function automatic logic [7:0] up_ref_get(longint unsigned addr);
    return up_ref.exists(addr) ? up_ref[addr] : fill_byte(addr);
  endfunction
  function automatic logic [7:0] up_sub_get(longint unsigned addr);
    return up_sub.exists(addr) ? up_sub[addr] : fill_byte(addr);
  endfunction
  function automatic logic [7:0] down_ref_get(longint unsigned addr);
    return down_ref.exists(addr) ? down_ref[addr] : fill_byte(addr);
  endfunction
  function automatic logic [7:0] down_sub_get(longint unsigned addr);
    return down_sub.exists(addr) ? down_sub[addr] : fill_byte(addr);
  endfunction

  function automatic void fail(case_e which, string message);
    errors[which]++;
    if (errors[which] <= 10) $display("ERROR %s: %s (cycle %0d)", which.name(), message, cycle);
  endfunction

  // Random bursts: up to 16 beats of at most 8 bytes from the 64-bit manager
  function automatic burst_t random_up_burst(longint unsigned window);
    burst_t b;
    int pick = $urandom_range(0, 9);
    b.size = $urandom_range(0, 3);
    if (pick < 6) begin
      b.burst = BURST_INCR;
      b.len   = $urandom_range(0, 15);
      b.addr  = window + longint'($urandom_range(0, 255));
    end else if (pick < 8) begin
      b.burst = BURST_WRAP;
      b.len   = (2 << $urandom_range(0, 3)) - 1;
      b.addr  = (window + longint'($urandom_range(0, 255))) & ~((64'd1 << b.size) - 1);
    end else begin
      b.burst = BURST_FIXED;
      b.len   = $urandom_range(0, 7);
      b.addr  = window + longint'($urandom_range(0, 255));
    end
    return b;
  endfunction

  // Random chunks as the target interface issues them: at most 128 bytes
  function automatic burst_t random_down_burst(longint unsigned window);
    burst_t b;
    longint unsigned bytes;
    longint unsigned room;
    int pick = $urandom_range(0, 9);
    b.size = $urandom_range(0, 5);
    bytes  = 64'd1 << b.size;
    if (pick < 6) begin
      b.burst = BURST_INCR;
      b.addr = window + longint'($urandom_range(0, 127));
      room = (window + 128 - (b.addr & ~(bytes - 1))) / bytes;
      b.len = $urandom_range(0, int'(room) - 1);
    end else if (pick < 8) begin
      b.burst = BURST_WRAP;
      do begin
        b.len = (2 << $urandom_range(0, 3)) - 1;
      end while (bytes * longint'(b.len + 1) > 128);
      b.addr = (window + longint'($urandom_range(0, 127))) & ~(bytes - 1);
    end else begin
      b.burst = BURST_FIXED;
      b.len   = $urandom_range(0, 3);
      b.addr  = window + longint'($urandom_range(0, 127));
    end
    return b;
  endfunction

  function automatic burst_t up_burst_of(ini_ax_t ax);
    burst_t b;
    b.addr  = ax.addr;
    b.size  = int'(ax.size);
    b.len   = int'(ax.len);
    b.burst = ax.burst;
    return b;
  endfunction

  function automatic burst_t down_burst_of(tgt_ax_t ax);
    burst_t b;
    b.addr  = ax.addr;
    b.size  = int'(ax.size);
    b.len   = int'(ax.len);
    b.burst = ax.burst;
    return b;
  endfunction

  // Expected 64-bit bursts for one 256-bit burst of the target side
  function automatic void expected_narrow(tgt_ax_t wide, ref tgt_ax_t narrow_list[$]);
    tgt_ax_t narrow = wide;
    longint unsigned bytes = 64'd1 << wide.size;
    longint unsigned first = wide.addr & ~64'd7;
    longint unsigned last_end;
    if (wide.size <= 3) begin
      narrow_list.push_back(narrow);
      return;
    end
    narrow.size = 3;
    if (wide.burst == BURST_FIXED) begin
      narrow.burst = BURST_INCR;
      last_end = (wide.addr & ~(bytes - 1)) + bytes;
      narrow.len = 8'((last_end - first) / 8 - 1);
      for (int beat = 0; beat <= int'(wide.len); beat++) narrow_list.push_back(narrow);
    end else if (wide.burst == BURST_WRAP) begin
      narrow.len = 8'(bytes * longint'(wide.len + 1) / 8 - 1);
      narrow_list.push_back(narrow);
    end else begin
      last_end   = (wide.addr & ~(bytes - 1)) + bytes * longint'(wide.len + 1);
      narrow.len = 8'((last_end - first) / 8 - 1);
      narrow_list.push_back(narrow);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Upsizing path: 64-bit manager at the tile, 256-bit subordinate model
  // ---------------------------------------------------------------------------

  ini_ax_t up_aw_todo[$];
  w64_t up_w_todo[$];
  ini_ax_t up_ar_todo[$];
  ini_ax_t up_aw_expect[$];
  w64_t up_w_expect[$];
  ini_ax_t up_ar_expect[$];
  ini_ax_t up_w_bursts[$];
  int up_w_beat;
  logic [1:0] up_b_expect[int][$];
  ini_ax_t up_r_expect[int][$];
  int up_r_beat[int];
  logic [1:0] up_r_resp_expect[int][$];
  int up_b_pending;
  int up_r_pending;
  ini_b_t up_b_queue[$];
  ini_ax_t up_rd_queue[$];
  int up_r_index;
  int up_r_next_beat;
  logic up_r_active = 1'b0;
  int up_ready_percent;

  // Manager: address, data and response ready
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_dwc_ini_req <= '0;
    end else begin
      if (tile_dwc_ini_req.aw_valid && dwc_tile_ini_rsp.aw_ready) tile_dwc_ini_req.aw_valid <= 1'b0;
      if (tile_dwc_ini_req.w_valid && dwc_tile_ini_rsp.w_ready) tile_dwc_ini_req.w_valid <= 1'b0;
      if (tile_dwc_ini_req.ar_valid && dwc_tile_ini_rsp.ar_ready) tile_dwc_ini_req.ar_valid <= 1'b0;
      if ((!tile_dwc_ini_req.aw_valid || dwc_tile_ini_rsp.aw_ready) && up_aw_todo.size() != 0 &&
          chance(
              70
          )) begin
        tile_dwc_ini_req.aw_valid <= 1'b1;
        tile_dwc_ini_req.aw <= up_aw_todo.pop_front();
      end
      if ((!tile_dwc_ini_req.w_valid || dwc_tile_ini_rsp.w_ready) && up_w_todo.size() != 0 &&
          chance(
              70
          )) begin
        tile_dwc_ini_req.w_valid <= 1'b1;
        tile_dwc_ini_req.w <= up_w_todo.pop_front();
      end
      if ((!tile_dwc_ini_req.ar_valid || dwc_tile_ini_rsp.ar_ready) && up_ar_todo.size() != 0 &&
          chance(
              70
          )) begin
        tile_dwc_ini_req.ar_valid <= 1'b1;
        tile_dwc_ini_req.ar <= up_ar_todo.pop_front();
      end
      tile_dwc_ini_req.b_ready <= chance(up_ready_percent);
      tile_dwc_ini_req.r_ready <= chance(up_ready_percent);
    end
  end

  // Manager: check B and R
  always @(posedge clk) begin
    if (rst_n && dwc_tile_ini_rsp.b_valid && tile_dwc_ini_req.b_ready) begin
      automatic int id = int'(dwc_tile_ini_rsp.b.id);
      checked[CASE_UP_WRITE]++;
      if (!up_b_expect.exists(id) || up_b_expect[id].size() == 0) begin
        fail(CASE_UP_WRITE, $sformatf("B with ID %0d and no write outstanding", id));
      end else begin
        automatic logic [1:0] resp = up_b_expect[id].pop_front();
        if (resp != dwc_tile_ini_rsp.b.resp) begin
          fail(CASE_UP_WRITE, $sformatf(
               "B ID %0d resp %0d, expected %0d", id, dwc_tile_ini_rsp.b.resp, resp));
        end
      end
      up_b_pending--;
    end
    if (rst_n && dwc_tile_ini_rsp.r_valid && tile_dwc_ini_req.r_ready) begin
      automatic int id = int'(dwc_tile_ini_rsp.r.id);
      if (!up_r_expect.exists(id) || up_r_expect[id].size() == 0) begin
        fail(CASE_UP_READ, $sformatf("R with ID %0d and no read outstanding", id));
      end else begin
        automatic burst_t b = up_burst_of(up_r_expect[id][0]);
        automatic int beat = up_r_beat.exists(id) ? up_r_beat[id] : 0;
        automatic longint unsigned lo = beat_address(b, beat);
        automatic longint unsigned hi = beat_end(b, beat);
        automatic logic [1:0] resp = up_r_resp_expect[id].pop_front();
        checked[CASE_UP_READ]++;
        for (longint unsigned addr = lo; addr < hi; addr++) begin
          automatic logic [7:0] got = dwc_tile_ini_rsp.r.data[8*(addr%8)+:8];
          if (got != up_ref_get(addr)) begin
            fail(CASE_UP_READ, $sformatf(
                 "R ID %0d beat %0d byte %0h read %0h, expected %0h",
                 id,
                 beat,
                 addr,
                 got,
                 up_ref_get(
                     addr
                 )
                 ));
          end
        end
        if (resp != dwc_tile_ini_rsp.r.resp) begin
          fail(CASE_UP_READ, $sformatf(
               "R ID %0d beat %0d resp %0d, expected %0d", id, beat, dwc_tile_ini_rsp.r.resp, resp
               ));
        end
        if (dwc_tile_ini_rsp.r.last != (beat == b.len)) begin
          fail(CASE_UP_READ, $sformatf(
               "R ID %0d beat %0d RLAST %0d", id, beat, dwc_tile_ini_rsp.r.last));
        end
        if (beat == b.len) begin
          void'(up_r_expect[id].pop_front());
          up_r_beat[id] = 0;
          up_r_pending--;
        end else begin
          up_r_beat[id] = beat + 1;
        end
      end
    end
  end

  // 256-bit subordinate: checks addresses and lane steering, keeps a memory
  always @(posedge clk) begin
    if (!rst_n) begin
      ni_dwc_ini_rsp <= '0;
      up_w_beat <= 0;
    end else begin
      ni_dwc_ini_rsp.aw_ready <= chance(up_ready_percent);
      ni_dwc_ini_rsp.w_ready  <= chance(up_ready_percent);
      ni_dwc_ini_rsp.ar_ready <= chance(up_ready_percent);

      if (dwc_ni_ini_req.aw_valid && ni_dwc_ini_rsp.aw_ready) begin
        automatic ini_ax_t expect_aw = up_aw_expect.pop_front();
        if (dwc_ni_ini_req.aw != expect_aw) begin
          fail(CASE_UP_WRITE, $sformatf("AW %p, expected %p", dwc_ni_ini_req.aw, expect_aw));
        end
        up_w_bursts.push_back(dwc_ni_ini_req.aw);
      end

      if (dwc_ni_ini_req.w_valid && ni_dwc_ini_rsp.w_ready) begin
        if (up_w_bursts.size() == 0) begin
          fail(CASE_UP_WRITE, "W beat passed before its AW");
        end else begin
          automatic burst_t b = up_burst_of(up_w_bursts[0]);
          automatic w64_t narrow = up_w_expect.pop_front();
          automatic longint unsigned addr = beat_address(b, up_w_beat);
          automatic int lane = int'((addr % 32) / 8);
          automatic logic [WIDE_STRB_W-1:0] strb = WIDE_STRB_W'(narrow.strb) << (8 * lane);
          if (dwc_ni_ini_req.w.strb != strb) begin
            fail(CASE_UP_WRITE, $sformatf(
                 "W beat %0d strobes %h, expected %h", up_w_beat, dwc_ni_ini_req.w.strb, strb));
          end
          if (dwc_ni_ini_req.w.last != (up_w_beat == b.len)) begin
            fail(CASE_UP_WRITE, $sformatf("W beat %0d WLAST %0d", up_w_beat, dwc_ni_ini_req.w.last
                 ));
          end
          for (int byte_index = 0; byte_index < 32; byte_index++) begin
            if (dwc_ni_ini_req.w.strb[byte_index]) begin
              up_sub[(addr&~64'd31)+longint'(byte_index)] = dwc_ni_ini_req.w.data[8*byte_index+:8];
            end
          end
          if (up_w_beat == b.len) begin
            automatic ini_b_t response;
            response.id   = up_w_bursts[0].id;
            response.resp = random_resp();
            up_b_queue.push_back(response);
            up_b_expect[int'(response.id)].push_back(response.resp);
            void'(up_w_bursts.pop_front());
            up_w_beat <= 0;
          end else begin
            up_w_beat <= up_w_beat + 1;
          end
        end
      end

      // Return write responses out of order across IDs
      if (ni_dwc_ini_rsp.b_valid && dwc_ni_ini_req.b_ready) ni_dwc_ini_rsp.b_valid <= 1'b0;
      if ((!ni_dwc_ini_rsp.b_valid || dwc_ni_ini_req.b_ready) && up_b_queue.size() != 0 && chance(
              60
          )) begin
        automatic int pick = $urandom_range(0, up_b_queue.size() - 1);
        for (int older = 0; older < pick; older++) begin
          if (up_b_queue[older].id == up_b_queue[pick].id) pick = older;
        end
        ni_dwc_ini_rsp.b_valid <= 1'b1;
        ni_dwc_ini_rsp.b <= up_b_queue[pick];
        up_b_queue.delete(pick);
      end

      if (dwc_ni_ini_req.ar_valid && ni_dwc_ini_rsp.ar_ready) begin
        automatic ini_ax_t expect_ar = up_ar_expect.pop_front();
        if (dwc_ni_ini_req.ar != expect_ar) begin
          fail(CASE_UP_READ, $sformatf("AR %p, expected %p", dwc_ni_ini_req.ar, expect_ar));
        end
        up_rd_queue.push_back(dwc_ni_ini_req.ar);
      end

      // Return read bursts whole, out of order across IDs, zero outside each beat's lanes
      if (ni_dwc_ini_rsp.r_valid && dwc_ni_ini_req.r_ready && ni_dwc_ini_rsp.r.last) begin
        up_rd_queue.delete(up_r_index);
        up_r_active = 1'b0;
      end
      if (!ni_dwc_ini_rsp.r_valid || dwc_ni_ini_req.r_ready) begin
        ni_dwc_ini_rsp.r_valid <= 1'b0;
        if (!up_r_active && up_rd_queue.size() != 0 && chance(70)) begin
          up_r_index = $urandom_range(0, up_rd_queue.size() - 1);
          for (int older = up_r_index - 1; older >= 0; older--) begin
            if (up_rd_queue[older].id == up_rd_queue[up_r_index].id) up_r_index = older;
          end
          up_r_active = 1'b1;
          up_r_next_beat = 0;
        end
        if (up_r_active && chance(70)) begin
          automatic burst_t b = up_burst_of(up_rd_queue[up_r_index]);
          automatic longint unsigned lo = beat_address(b, up_r_next_beat);
          automatic longint unsigned hi = beat_end(b, up_r_next_beat);
          automatic ini_r256_t r = '0;
          r.id   = up_rd_queue[up_r_index].id;
          r.resp = random_resp();
          r.last = (up_r_next_beat == b.len);
          for (longint unsigned addr = lo; addr < hi; addr++) begin
            r.data[8*(addr%32)+:8] = up_sub_get(addr);
          end
          up_r_resp_expect[int'(r.id)].push_back(r.resp);
          up_r_next_beat++;
          ni_dwc_ini_rsp.r_valid <= 1'b1;
          ni_dwc_ini_rsp.r <= r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Downsizing path: 256-bit manager as the target interface, 64-bit subordinate model
  // ---------------------------------------------------------------------------

  tgt_ax_t down_aw_todo[$];
  w256_t down_w_todo[$];
  tgt_ax_t down_ar_todo[$];
  tgt_ax_t down_aw_expect[$];
  tgt_ax_t down_ar_expect[$];
  tgt_ax_t down_w_bursts[$];
  int down_w_beat;
  int down_b_count[int][$];
  tgt_ax_t down_r_expect[int][$];
  int down_r_beat[int];
  logic [1:0] down_b_log[int][$];
  logic [1:0] down_r_log[int][$];
  int down_b_pending;
  int down_r_pending;
  tgt_b_t down_b_queue[$];
  tgt_ax_t down_rd_queue[$];
  int down_r_index;
  int down_r_next_beat;
  logic down_r_active = 1'b0;
  w64_t down_w_pending[$];
  int down_ready_percent;

  // Manager: address, data and response ready
  always @(posedge clk) begin
    if (!rst_n) begin
      ni_dwc_tgt_req <= '0;
    end else begin
      if (ni_dwc_tgt_req.aw_valid && dwc_ni_tgt_rsp.aw_ready) ni_dwc_tgt_req.aw_valid <= 1'b0;
      if (ni_dwc_tgt_req.w_valid && dwc_ni_tgt_rsp.w_ready) ni_dwc_tgt_req.w_valid <= 1'b0;
      if (ni_dwc_tgt_req.ar_valid && dwc_ni_tgt_rsp.ar_ready) ni_dwc_tgt_req.ar_valid <= 1'b0;
      if ((!ni_dwc_tgt_req.aw_valid || dwc_ni_tgt_rsp.aw_ready) && down_aw_todo.size() != 0 &&
          chance(
              70
          )) begin
        ni_dwc_tgt_req.aw_valid <= 1'b1;
        ni_dwc_tgt_req.aw <= down_aw_todo.pop_front();
      end
      if ((!ni_dwc_tgt_req.w_valid || dwc_ni_tgt_rsp.w_ready) && down_w_todo.size() != 0 && chance(
              70
          )) begin
        ni_dwc_tgt_req.w_valid <= 1'b1;
        ni_dwc_tgt_req.w <= down_w_todo.pop_front();
      end
      if ((!ni_dwc_tgt_req.ar_valid || dwc_ni_tgt_rsp.ar_ready) && down_ar_todo.size() != 0 &&
          chance(
              70
          )) begin
        ni_dwc_tgt_req.ar_valid <= 1'b1;
        ni_dwc_tgt_req.ar <= down_ar_todo.pop_front();
      end
      ni_dwc_tgt_req.b_ready <= chance(down_ready_percent);
      ni_dwc_tgt_req.r_ready <= chance(down_ready_percent);
    end
  end

  // Manager: check merged B and packed R against the 64-bit responses of this cycle and before
  always @(posedge clk) begin
    if (rst_n && tile_dwc_tgt_rsp.b_valid && dwc_tile_tgt_req.b_ready) begin
      down_b_log[int'(tile_dwc_tgt_rsp.b.id)].push_back(tile_dwc_tgt_rsp.b.resp);
    end
    if (rst_n && tile_dwc_tgt_rsp.r_valid && dwc_tile_tgt_req.r_ready) begin
      down_r_log[int'(tile_dwc_tgt_rsp.r.id)].push_back(tile_dwc_tgt_rsp.r.resp);
    end
    if (rst_n && dwc_ni_tgt_rsp.b_valid && ni_dwc_tgt_req.b_ready) begin
      automatic int id = int'(dwc_ni_tgt_rsp.b.id);
      checked[CASE_DOWN_WRITE]++;
      if (!down_b_count.exists(id) || down_b_count[id].size() == 0) begin
        fail(CASE_DOWN_WRITE, $sformatf("B with ID %0h and no write outstanding", id));
      end else begin
        automatic int parts = down_b_count[id].pop_front();
        automatic logic [1:0] resp = RESP_EXOKAY;
        if (down_b_log[id].size() < parts) begin
          fail(CASE_DOWN_WRITE, $sformatf("B ID %0h before its %0d responses", id, parts));
        end else begin
          for (int part = 0; part < parts; part++) resp = worst(resp, down_b_log[id].pop_front());
          if (resp != dwc_ni_tgt_rsp.b.resp) begin
            fail(CASE_DOWN_WRITE, $sformatf(
                 "B ID %0h resp %0d, expected %0d", id, dwc_ni_tgt_rsp.b.resp, resp));
          end
        end
      end
      down_b_pending--;
    end
    if (rst_n && dwc_ni_tgt_rsp.r_valid && ni_dwc_tgt_req.r_ready) begin
      automatic int id = int'(dwc_ni_tgt_rsp.r.id);
      if (!down_r_expect.exists(id) || down_r_expect[id].size() == 0) begin
        fail(CASE_DOWN_READ, $sformatf("R with ID %0h and no read outstanding", id));
      end else begin
        automatic burst_t b = down_burst_of(down_r_expect[id][0]);
        automatic int beat = down_r_beat.exists(id) ? down_r_beat[id] : 0;
        automatic longint unsigned lo = beat_address(b, beat);
        automatic longint unsigned hi = beat_end(b, beat);
        automatic logic [1:0] resp = RESP_EXOKAY;
        checked[CASE_DOWN_READ]++;
        for (longint unsigned addr = lo; addr < hi; addr++) begin
          automatic logic [7:0] got = dwc_ni_tgt_rsp.r.data[8*(addr%32)+:8];
          if (got != down_ref_get(addr)) begin
            fail(CASE_DOWN_READ, $sformatf(
                 "R ID %0h beat %0d byte %0h read %0h, expected %0h",
                 id,
                 beat,
                 addr,
                 got,
                 down_ref_get(
                     addr
                 )
                 ));
          end
        end
        // One 64-bit beat per 8-byte word the beat touches
        for (longint unsigned word = lo & ~64'd7; word < hi; word += 8) begin
          if (down_r_log[id].size() == 0) begin
            fail(CASE_DOWN_READ, $sformatf("R ID %0h beat %0d before its 64-bit beats", id, beat));
          end else begin
            resp = worst(resp, down_r_log[id].pop_front());
          end
          if (b.size < 3) break;
        end
        if (resp != dwc_ni_tgt_rsp.r.resp) begin
          fail(CASE_DOWN_READ, $sformatf(
               "R ID %0h beat %0d resp %0d, expected %0d", id, beat, dwc_ni_tgt_rsp.r.resp, resp));
        end
        if (dwc_ni_tgt_rsp.r.last != (beat == b.len)) begin
          fail(CASE_DOWN_READ, $sformatf(
               "R ID %0h beat %0d RLAST %0d", id, beat, dwc_ni_tgt_rsp.r.last));
        end
        if (beat == b.len) begin
          void'(down_r_expect[id].pop_front());
          down_r_beat[id] = 0;
          down_r_pending--;
        end else begin
          down_r_beat[id] = beat + 1;
        end
      end
    end
  end

  // 64-bit subordinate: checks recomputed bursts, keeps a memory
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_dwc_tgt_rsp <= '0;
      down_w_beat = 0;
    end else begin
      tile_dwc_tgt_rsp.aw_ready <= chance(down_ready_percent);
      tile_dwc_tgt_rsp.w_ready  <= chance(down_ready_percent);
      tile_dwc_tgt_rsp.ar_ready <= chance(down_ready_percent);

      if (dwc_tile_tgt_req.aw_valid && tile_dwc_tgt_rsp.aw_ready) begin
        automatic tgt_ax_t expect_aw = down_aw_expect.pop_front();
        if (dwc_tile_tgt_req.aw != expect_aw) begin
          fail(CASE_DOWN_WRITE, $sformatf("AW %p, expected %p", dwc_tile_tgt_req.aw, expect_aw));
        end
        down_w_bursts.push_back(dwc_tile_tgt_req.aw);
      end

      // Keep 64-bit W beats until their AW has arrived, which may come later
      if (dwc_tile_tgt_req.w_valid && tile_dwc_tgt_rsp.w_ready) begin
        down_w_pending.push_back(dwc_tile_tgt_req.w);
      end
      while (down_w_pending.size() != 0 && down_w_bursts.size() != 0) begin
        automatic w64_t w = down_w_pending.pop_front();
        automatic burst_t b = down_burst_of(down_w_bursts[0]);
        automatic longint unsigned lo = beat_address(b, down_w_beat);
        automatic longint unsigned hi = beat_end(b, down_w_beat);
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          automatic longint unsigned addr = (lo & ~64'd7) + longint'(byte_index);
          if (w.strb[byte_index]) begin
            if (addr < lo || addr >= hi) begin
              fail(CASE_DOWN_WRITE, $sformatf("strobe outside the beat at %0h", addr));
            end
            down_sub[addr] = w.data[8*byte_index+:8];
          end
        end
        if (w.last != (down_w_beat == b.len)) begin
          fail(CASE_DOWN_WRITE, $sformatf(
               "64-bit W beat %0d of %0d WLAST %0d", down_w_beat, b.len + 1, w.last));
        end
        if (down_w_beat == b.len || w.last) begin
          automatic tgt_b_t response;
          response.id   = down_w_bursts[0].id;
          response.resp = random_resp();
          down_b_queue.push_back(response);
          void'(down_w_bursts.pop_front());
          down_w_beat = 0;
        end else begin
          down_w_beat++;
        end
      end

      // Return write responses out of order across IDs
      if (tile_dwc_tgt_rsp.b_valid && dwc_tile_tgt_req.b_ready) tile_dwc_tgt_rsp.b_valid <= 1'b0;
      if ((!tile_dwc_tgt_rsp.b_valid || dwc_tile_tgt_req.b_ready) && down_b_queue.size() != 0 &&
          chance(
              60
          )) begin
        automatic int pick = $urandom_range(0, down_b_queue.size() - 1);
        for (int older = 0; older < pick; older++) begin
          if (down_b_queue[older].id == down_b_queue[pick].id) pick = older;
        end
        tile_dwc_tgt_rsp.b_valid <= 1'b1;
        tile_dwc_tgt_rsp.b <= down_b_queue[pick];
        down_b_queue.delete(pick);
      end

      if (dwc_tile_tgt_req.ar_valid && tile_dwc_tgt_rsp.ar_ready) begin
        automatic tgt_ax_t expect_ar = down_ar_expect.pop_front();
        if (dwc_tile_tgt_req.ar != expect_ar) begin
          fail(CASE_DOWN_READ, $sformatf("AR %p, expected %p", dwc_tile_tgt_req.ar, expect_ar));
        end
        down_rd_queue.push_back(dwc_tile_tgt_req.ar);
      end

      // Return read bursts whole, out of order across IDs
      if (tile_dwc_tgt_rsp.r_valid && dwc_tile_tgt_req.r_ready && tile_dwc_tgt_rsp.r.last) begin
        down_rd_queue.delete(down_r_index);
        down_r_active = 1'b0;
      end
      if (!tile_dwc_tgt_rsp.r_valid || dwc_tile_tgt_req.r_ready) begin
        tile_dwc_tgt_rsp.r_valid <= 1'b0;
        if (!down_r_active && down_rd_queue.size() != 0 && chance(70)) begin
          down_r_index = $urandom_range(0, down_rd_queue.size() - 1);
          for (int older = down_r_index - 1; older >= 0; older--) begin
            if (down_rd_queue[older].id == down_rd_queue[down_r_index].id) down_r_index = older;
          end
          down_r_active = 1'b1;
          down_r_next_beat = 0;
        end
        if (down_r_active && chance(70)) begin
          automatic burst_t b = down_burst_of(down_rd_queue[down_r_index]);
          automatic longint unsigned lo = beat_address(b, down_r_next_beat);
          automatic tgt_r64_t r = '0;
          r.id   = down_rd_queue[down_r_index].id;
          r.resp = random_resp();
          r.last = (down_r_next_beat == b.len);
          for (int byte_index = 0; byte_index < 8; byte_index++) begin
            r.data[8*byte_index+:8] = down_sub_get((lo & ~64'd7) + longint'(byte_index));
          end
          down_r_next_beat++;
          tile_dwc_tgt_rsp.r_valid <= 1'b1;
          tile_dwc_tgt_rsp.r <= r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic queue_up_write(longint unsigned window);
    burst_t  b = random_up_burst(window);
    ini_ax_t aw = '0;
    aw.id = 8'($urandom_range(0, 3));
    aw.addr = 40'(b.addr);
    aw.len = 8'(b.len);
    aw.size = 3'(b.size);
    aw.burst = b.burst;
    up_aw_todo.push_back(aw);
    up_aw_expect.push_back(aw);
    for (int beat = 0; beat <= b.len; beat++) begin
      longint unsigned lo = beat_address(b, beat);
      longint unsigned hi = beat_end(b, beat);
      w64_t w;
      w.data = {$urandom(), $urandom()};
      w.strb = '0;
      w.last = (beat == b.len);
      for (longint unsigned addr = lo; addr < hi; addr++) begin
        if (chance(85)) begin
          w.strb[addr%8] = 1'b1;
          up_ref[addr]   = w.data[8*(addr%8)+:8];
        end
      end
      up_w_todo.push_back(w);
      up_w_expect.push_back(w);
    end
    up_b_pending++;
  endtask

  task automatic queue_up_read(longint unsigned window);
    burst_t  b = random_up_burst(window);
    ini_ax_t ar = '0;
    ar.id = 8'($urandom_range(0, 3));
    ar.addr = 40'(b.addr);
    ar.len = 8'(b.len);
    ar.size = 3'(b.size);
    ar.burst = b.burst;
    up_ar_todo.push_back(ar);
    up_ar_expect.push_back(ar);
    up_r_expect[int'(ar.id)].push_back(ar);
    up_r_pending++;
  endtask

  function automatic logic [13:0] random_tgt_id();
    return 14'({$urandom_range(0, 2), 8'($urandom_range(0, 1))});
  endfunction

  task automatic queue_down_write(longint unsigned window);
    burst_t  b = random_down_burst(window);
    tgt_ax_t aw = '0;
    aw.id = random_tgt_id();
    aw.addr = 40'(b.addr);
    aw.len = 8'(b.len);
    aw.size = 3'(b.size);
    aw.burst = b.burst;
    down_aw_todo.push_back(aw);
    expected_narrow(aw, down_aw_expect);
    down_b_count[int'(aw.id)].push_back((aw.size > 3 && aw.burst == BURST_FIXED) ? b.len + 1 : 1);
    for (int beat = 0; beat <= b.len; beat++) begin
      longint unsigned lo = beat_address(b, beat);
      longint unsigned hi = beat_end(b, beat);
      w256_t w;
      for (int word = 0; word < 8; word++) w.data[32*word+:32] = $urandom();
      w.strb = '0;
      w.last = (beat == b.len);
      for (longint unsigned addr = lo; addr < hi; addr++) begin
        if (chance(85)) begin
          w.strb[addr%32] = 1'b1;
          down_ref[addr]  = w.data[8*(addr%32)+:8];
        end
      end
      down_w_todo.push_back(w);
    end
    down_b_pending++;
  endtask

  task automatic queue_down_read(longint unsigned window);
    burst_t  b = random_down_burst(window);
    tgt_ax_t ar = '0;
    ar.id = random_tgt_id();
    ar.addr = 40'(b.addr);
    ar.len = 8'(b.len);
    ar.size = 3'(b.size);
    ar.burst = b.burst;
    down_ar_todo.push_back(ar);
    expected_narrow(ar, down_ar_expect);
    down_r_expect[int'(ar.id)].push_back(ar);
    down_r_pending++;
  endtask

  task automatic wait_idle(string phase);
    longint unsigned start = cycle;
    while (up_b_pending != 0 || up_r_pending != 0 || down_b_pending != 0 || down_r_pending != 0)
    begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        $display("ERROR %s phase timed out: %0d up B, %0d up R, %0d down B, %0d down R pending",
                 phase, up_b_pending, up_r_pending, down_b_pending, down_r_pending);
        for (int which = 0; which < NUM_CASES; which++) errors[which]++;
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic compare_memories(int round);
    foreach (up_ref[addr]) begin
      if (up_sub_get(addr) != up_ref[addr]) begin
        fail(CASE_UP_WRITE, $sformatf(
             "round %0d byte %0h holds %0h, expected %0h",
             round,
             addr,
             up_sub_get(
                 addr
             ),
             up_ref[addr]
             ));
      end
    end
    foreach (down_ref[addr]) begin
      if (down_sub_get(addr) != down_ref[addr]) begin
        fail(CASE_DOWN_WRITE, $sformatf(
             "round %0d byte %0h holds %0h, expected %0h",
             round,
             addr,
             down_sub_get(
                 addr
             ),
             down_ref[addr]
             ));
      end
    end
    foreach (up_sub[addr]) begin
      if (!up_ref.exists(addr)) fail(CASE_UP_WRITE, $sformatf("stray write at %0h", addr));
    end
    foreach (down_sub[addr]) begin
      if (!down_ref.exists(addr)) fail(CASE_DOWN_WRITE, $sformatf("stray write at %0h", addr));
    end
  endtask

  // Reset the converter in mid-traffic and drop every model's state with it
  task automatic reset_midtraffic();
    repeat ($urandom_range(20, 60)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    $display("tb_dwc: reset asserted at cycle %0d", cycle);
    repeat (3) begin
      @(negedge clk);
      if (dwc_tile_tgt_req.aw_valid || dwc_tile_tgt_req.w_valid || dwc_tile_tgt_req.ar_valid ||
          dwc_ni_tgt_rsp.b_valid || dwc_ni_tgt_rsp.r_valid) begin
        fail(CASE_RESET, "converter drives VALID while in reset");
      end
    end
    up_aw_todo.delete();
    up_w_todo.delete();
    up_ar_todo.delete();
    up_aw_expect.delete();
    up_w_expect.delete();
    up_ar_expect.delete();
    up_w_bursts.delete();
    up_b_expect.delete();
    up_r_expect.delete();
    up_r_beat.delete();
    up_r_resp_expect.delete();
    up_b_queue.delete();
    up_rd_queue.delete();
    up_r_active  = 1'b0;
    up_b_pending = 0;
    up_r_pending = 0;
    down_aw_todo.delete();
    down_w_todo.delete();
    down_ar_todo.delete();
    down_aw_expect.delete();
    down_ar_expect.delete();
    down_w_bursts.delete();
    down_w_pending.delete();
    down_b_count.delete();
    down_r_expect.delete();
    down_r_beat.delete();
    down_b_log.delete();
    down_r_log.delete();
    down_b_queue.delete();
    down_rd_queue.delete();
    down_r_active  = 1'b0;
    down_b_pending = 0;
    down_r_pending = 0;
    up_ref.delete();
    up_sub.delete();
    down_ref.delete();
    down_sub.delete();
    rst_n = 1'b1;
    checked[CASE_RESET]++;
  endtask

  initial begin
    string names[NUM_CASES] = '{
        "dwc_up_write",
        "dwc_up_read",
        "dwc_down_write",
        "dwc_down_read",
        "dwc_reset_midtraffic"
    };
    int errors_before;
    int failed = 0;
    $display("tb_dwc: %0d rounds of %0d bursts per direction", ROUNDS, BURSTS);
    up_ready_percent   = 100;
    down_ready_percent = 100;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      // Alternate full throughput with heavy backpressure
      up_ready_percent   = (round % 2 == 0) ? 100 : 35;
      down_ready_percent = (round % 2 == 0) ? 100 : 40;
      for (int index = 0; index < BURSTS; index++) begin
        queue_up_write(UP_BASE + 64'h400 * longint'($urandom_range(0, 3)));
        queue_down_write(DOWN_BASE + 64'h80 * longint'($urandom_range(0, 7)));
      end
      wait_idle("write");
      compare_memories(round);
      for (int index = 0; index < BURSTS; index++) begin
        queue_up_read(UP_BASE + 64'h400 * longint'($urandom_range(0, 3)));
        queue_down_read(DOWN_BASE + 64'h80 * longint'($urandom_range(0, 7)));
      end
      wait_idle("read");
      // Cut the next round short with a reset, then require a clean round after it
      if (round == ROUNDS - 2) begin
        for (int index = 0; index < BURSTS; index++) begin
          queue_up_write(UP_BASE + 64'h400 * longint'($urandom_range(0, 3)));
          queue_down_write(DOWN_BASE + 64'h80 * longint'($urandom_range(0, 7)));
          queue_up_read(UP_BASE + 64'h400 * longint'($urandom_range(0, 3)) + 64'h1000);
          queue_down_read(DOWN_BASE + 64'h80 * longint'($urandom_range(0, 7)) + 64'h1000);
        end
        reset_midtraffic();
        errors_before = errors[CASE_UP_WRITE] + errors[CASE_UP_READ] + errors[CASE_DOWN_WRITE] +
            errors[CASE_DOWN_READ];
      end
      if (round == ROUNDS - 1) begin
        if (errors[CASE_UP_WRITE] + errors[CASE_UP_READ] + errors[CASE_DOWN_WRITE] +
            errors[CASE_DOWN_READ] != errors_before) begin
          fail(CASE_RESET, "round after the reset failed");
        end
      end
      $display("tb_dwc: round %0d done at cycle %0d, checked %0d/%0d/%0d/%0d beats or bursts",
               round, cycle, checked[CASE_UP_WRITE], checked[CASE_UP_READ],
               checked[CASE_DOWN_WRITE], checked[CASE_DOWN_READ]);
    end
    for (int which = 0; which < NUM_CASES; which++) begin
      if (checked[which] == 0) begin
        $display("ERROR %s checked nothing", names[which]);
        errors[which]++;
      end
      if (errors[which] == 0) begin
        $display("PASS %s", names[which]);
      end else begin
        $display("FAIL %s", names[which]);
        failed++;
      end
    end
    if (failed != 0) $fatal(1, "tb_dwc: %0d cases failed", failed);
    $finish;
  end

endmodule
