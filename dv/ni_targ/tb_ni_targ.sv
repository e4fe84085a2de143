// Target network interface testbench

module tb_ni_targ;
  import wp_pkg::*;
  import wp_axi_pkg::*;

  parameter int unsigned RD_ENTRIES = 64;
  parameter int unsigned WR_ENTRIES = 32;
  localparam int unsigned NODE_ID = 7;
  localparam int unsigned NUM_SRCS = 4;

  logic clk_noc = 1'b0;
  logic rst_noc_n;
  logic tile_rst_sync_n;
  tgt256_req_t axi_req;
  tgt256_rsp_t axi_rsp;
  logic [1:0] req_valid;
  flit_t [1:0] req_flit;
  logic [1:0] req_ready;
  logic [1:0] rsp_valid;
  flit_t [1:0] rsp_flit;
  logic [1:0] rsp_ready;
  tgt_cfg_t cfg;
  logic fence_clear;
  logic fenced;

  always #5 clk_noc = ~clk_noc;

  wp_ni_targ #(
      .MESH_X    (6),
      .MESH_Y    (6),
      .NODE_TABLE(default_node_table(6, 6, 1'b0)),
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) dut (
      .clk_noc            (clk_noc),
      .rst_noc_n          (rst_noc_n),
      .node_id            (node_t'(NODE_ID)),
      .tile_rst_sync_n    (tile_rst_sync_n),
      .ni_tile_axi_req    (axi_req),
      .tile_ni_axi_rsp    (axi_rsp),
      .node_ni_req_valid  (req_valid),
      .node_ni_req_flit   (req_flit),
      .ni_node_req_ready  (req_ready),
      .ni_node_rsp_valid  (rsp_valid),
      .ni_node_rsp_flit   (rsp_flit),
      .node_ni_rsp_ready  (rsp_ready),
      .regs_ni_cfg        (cfg),
      .regs_ni_fence_clear(fence_clear),
      .ni_regs_fenced     (fenced)
  );

  // One chunk as the initiator sent it, and what the subordinate did with it
  class Txn;
    bit write;
    int cls;
    int src;
    int axi_id;
    int tag;
    logic [39:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    bit lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [1:0] urgency;
    logic [255:0] wdata[$];
    logic [31:0] wstrb[$];
    bit issued;
    logic [255:0] rdata[$];
    logic [1:0] rresp[$];
    bit b_done;
    logic [1:0] bresp;
    bit may_answer;
    bit answered;
    bit expect_ex;
    logic [1:0] ex_code;
    longint sent_cycle;
  endclass

  // Case settings
  string case_name;
  int errors = 0;
  longint cycle = 0;
  int ar_ready_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int r_valid_pct = 80;
  int b_valid_pct = 70;
  int rsp_ready_pct[2] = '{80, 80};
  int req_valid_pct = 80;
  int err_pct = 5;
  int min_latency = 2;
  int max_latency = 40;
  bit sub_stop = 1'b0;
  bit debug = 1'b0;

  // Scoreboard
  Txn live[int];
  Txn exp_ar[int][$];
  Txn exp_aw[int][$];
  int next_tag[NUM_SRCS];
  int responses = 0;
  int answered_count = 0;

  // Request drivers
  flit_t drv_flits[2][$];
  bit drv_active[2];
  bit req_fired[2];
  bit r_fired;
  bit b_fired;

  // Subordinate model
  Txn sub_rd[int][$];
  longint sub_rd_time[int][$];
  Txn sub_aw_order[$];
  int sub_w_beat;
  Txn sub_b[int][$];
  longint sub_b_time[int][$];
  Txn cur_r;
  int cur_r_beat;
  logic [7:0] mem[logic [39:0]];
  logic [39:0] ex_addr[int];
  int ex_bytes[int];
  int r_beats_seen = 0;

  // Response collectors
  flit_t col_flits[2][$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, msg);
  endfunction

  // Reference AXI arithmetic
  function automatic logic [39:0] beat_addr(Txn t, int beat);
    longint bytes = longint'(1) << t.size;
    longint total = bytes * (t.len + 1);
    longint start = longint'(t.addr);
    longint aligned = (start / bytes) * bytes;
    longint base = (start / total) * total;
    longint addr;
    case (t.burst)
      BURST_FIXED: return t.addr;
      BURST_WRAP: begin
        addr = start + beat * bytes;
        if (addr >= base + total) addr -= total;
        return 40'(addr);
      end
      default: return (beat == 0) ? t.addr : 40'(aligned + beat * bytes);
    endcase
  endfunction

  function automatic logic [31:0] lanes_of(Txn t, int beat);
    logic [39:0] addr = beat_addr(t, beat);
    int bytes = 1 << t.size;
    int low = int'(addr[4:0]);
    int high = int'(addr[4:0] & ~5'(bytes - 1)) + bytes - 1;
    logic [31:0] mask = '0;
    for (int lane = low; lane <= high; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  function automatic int flit_of(Txn t, int beat);
    longint total = (longint'(1) << t.size) * (t.len + 1);
    longint first;
    if (t.burst == BURST_FIXED) return beat;
    first = (t.burst == BURST_WRAP) ? (longint'(t.addr) / total) * total : longint'(t.addr);
    return int'((longint'(beat_addr(t, beat)) >> 5) - (first >> 5));
  endfunction

  function automatic int flits_of(Txn t);
    int count = 0;
    for (int beat = 0; beat <= t.len; beat++) begin
      if (flit_of(t, beat) + 1 > count) count = flit_of(t, beat) + 1;
    end
    if (t.burst == BURST_WRAP && ((1 << t.size) * (t.len + 1)) > 32) begin
      count = ((1 << t.size) * (t.len + 1)) / 32;
    end
    return count;
  endfunction

  function automatic int rank_of(logic [1:0] resp);
    case (resp)
      RESP_DECERR: return 3;
      RESP_SLVERR: return 2;
      RESP_OKAY: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic logic [7:0] mem_read(logic [39:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'h5a);
  endfunction

  // Build the request packet from the packet format
  function automatic void send(Txn t);
    head_t head;
    flit_t flit;
    int nflits = flits_of(t);
    logic [255:0] data[4];
    logic [127:0] side = '0;
    head = '0;
    head.dst = node_t'(NODE_ID);
    head.src = node_t'(t.src);
    head.mtype = t.write ? MSG_WR_REQ : MSG_RD_REQ;
    head.tclass = traffic_class_e'(t.cls);
    head.urgency = t.urgency;
    head.tenant = 3'(t.src);
    head.tag = 8'(t.tag);
    head.axi_id = 8'(t.axi_id);
    head.addr = t.addr;
    head.len = 8'(t.len);
    head.size = 3'(t.size);
    head.burst = t.burst;
    head.lock = t.lock;
    head.cache = t.cache;
    head.prot = t.prot;
    head.qos = t.qos;
    head.data_flits = 3'(nflits);
    head.inject_time = 16'(cycle);
    for (int k = 0; k < 4; k++) data[k] = {8{$urandom}};
    if (t.write) begin
      for (int beat = 0; beat <= t.len; beat++) begin
        int k = flit_of(t, beat);
        for (int lane = 0; lane < 32; lane++) begin
          if (t.wstrb[beat][lane]) begin
            data[k][lane*8+:8] = t.wdata[beat][lane*8+:8];
            side[k*32+lane] = 1'b1;
          end
        end
      end
      head.side = side;
    end
    flit.vc = vc_of(traffic_class_e'(t.cls), MSG_REQUEST);
    flit.head = 1'b1;
    flit.tail = !t.write;
    flit.payload = head_to_payload(head);
    drv_flits[t.cls].push_back(flit);
    if (t.write) begin
      for (int k = 0; k < nflits; k++) begin
        flit.head = 1'b0;
        flit.tail = (k == nflits - 1);
        flit.payload = data[k];
        drv_flits[t.cls].push_back(flit);
      end
    end
    t.sent_cycle = cycle;
    live[t.src*256+t.tag] = t;
    if (t.write) exp_aw[t.src*256+t.axi_id].push_back(t);
    else exp_ar[t.src*256+t.axi_id].push_back(t);
  endfunction

  // Random chunk under the chunking rules
  function automatic Txn make_txn(bit write, int cls, logic [39:0] base, int region);
    Txn t = new;
    int src;
    int bytes;
    int max_beats;
    int pick;
    src = $urandom_range(NUM_SRCS - 1);
    do begin
      next_tag[src] = (next_tag[src] + 1) % 256;
    end while (live.exists(
        src * 256 + next_tag[src]
    ));
    t.write = write;
    t.cls = cls;
    t.src = src;
    t.tag = next_tag[src];
    t.axi_id = $urandom_range(3) * 2 + cls;
    t.size = ($urandom_range(2) == 0) ? $urandom_range(4) : 5;
    bytes = 1 << t.size;
    pick = $urandom_range(9);
    t.addr = base + 40'($urandom_range(region - 1));
    if (pick < 6) begin
      t.burst = BURST_INCR;
      max_beats = (128 - (int'(t.addr[6:0]) & ~(bytes - 1))) / bytes;
      t.len = ($urandom_range(3) == 0) ?
          $urandom_range(max_beats - 1) : (max_beats > 4 ? $urandom_range(3) : max_beats - 1);
    end else if (pick < 8) begin
      t.burst = BURST_WRAP;
      do begin
        t.len = (2 << $urandom_range(3)) - 1;
      end while (bytes * (t.len + 1) > 128);
      t.addr = t.addr & ~40'(bytes - 1);
    end else begin
      t.burst = BURST_FIXED;
      t.len   = $urandom_range(3);
    end
    t.lock = 1'b0;
    t.cache = 4'($urandom);
    t.prot = 3'($urandom);
    t.qos = 4'($urandom);
    t.urgency = 2'($urandom);
    if (write) fill_wdata(t);
    return t;
  endfunction

  function automatic void fill_wdata(Txn t);
    t.wdata.delete();
    t.wstrb.delete();
    for (int beat = 0; beat <= t.len; beat++) begin
      logic [31:0] strb = lanes_of(t, beat);
      if ($urandom_range(3) == 0) strb = strb & 32'($urandom);
      t.wdata.push_back({8{$urandom}});
      t.wstrb.push_back(strb);
    end
  endfunction

  function automatic Txn make_exclusive(bit write, int src, int axi_id, logic [39:0] addr, int size,
                                        int len);
    Txn t = new;
    t.write = write;
    t.cls   = axi_id % 2;
    t.src   = src;
    do begin
      next_tag[src] = (next_tag[src] + 1) % 256;
    end while (live.exists(
        src * 256 + next_tag[src]
    ));
    t.tag = next_tag[src];
    t.axi_id = axi_id;
    t.addr = addr;
    t.size = size;
    t.len = len;
    t.burst = BURST_INCR;
    t.lock = 1'b1;
    t.cache = 4'd3;
    t.prot = 3'd0;
    t.qos = 4'd5;
    t.urgency = 2'd0;
    if (write) begin
      fill_wdata(t);
      for (int beat = 0; beat <= t.len; beat++) t.wstrb[beat] = lanes_of(t, beat);
    end
    return t;
  endfunction

  // Subordinate: check an address beat against the oldest chunk of its ID
  function automatic Txn match_ax(tgt_ax_t ax, bit write);
    int id = int'(ax.id);
    Txn t;
    while (1) begin
      if (write ? (!exp_aw.exists(
              id
          ) || exp_aw[id].size() == 0) : (!exp_ar.exists(
              id
          ) || exp_ar[id].size() == 0)) begin
        break;
      end
      t = write ? exp_aw[id].pop_front() : exp_ar[id].pop_front();
      if (ax.addr == t.addr && ax.len == 8'(t.len) && ax.size == 3'(t.size) &&
          ax.burst == t.burst) begin
        if (ax.lock != t.lock || ax.cache != t.cache || ax.prot != t.prot ||
            ax.qos != {t.cls == 0, t.qos[2:0]}) begin
          fail($sformatf("%s attributes differ for tag %0d", write ? "AW" : "AR", t.tag));
        end
        t.issued = 1'b1;
        return t;
      end
      if (!t.may_answer) begin
        fail($sformatf(
             "%s id %0h addr %0h out of order (expected addr %0h)",
             write ? "AW" : "AR",
             id,
             ax.addr,
             t.addr
             ));
        return null;
      end
    end
    fail($sformatf("%s id %0h addr %0h matches no request", write ? "AW" : "AR", id, ax.addr));
    return null;
  endfunction

  // Subordinate write of one completed burst
  function automatic void sub_write_done(Txn t);
    int id = t.src * 256 + t.axi_id;
    bit ok = 1'b1;
    longint low = longint'(t.addr);
    longint high = longint'(beat_addr(t, t.len)) + (1 << t.size);
    if (t.lock) begin
      ok = ex_addr.exists(id) && ex_addr[id] == t.addr &&
          ex_bytes[id] == (1 << t.size) * (t.len + 1);
      t.bresp = ok ? RESP_EXOKAY : RESP_OKAY;
      if (ex_addr.exists(id)) ex_addr.delete(id);
    end else begin
      t.bresp = ($urandom_range(99) < err_pct) ? RESP_SLVERR : RESP_OKAY;
    end
    if (ok) begin
      foreach (ex_addr[other]) begin
        if (longint'(ex_addr[other]) < high && longint'(ex_addr[other]) + ex_bytes[other] > low)
          ex_addr.delete(other);
      end
      for (int beat = 0; beat <= t.len; beat++) begin
        logic [39:0] window = beat_addr(t, beat) & ~40'd31;
        for (int lane = 0; lane < 32; lane++) begin
          if (t.wstrb[beat][lane]) mem[window+40'(lane)] = t.wdata[beat][lane*8+:8];
        end
      end
    end
    sub_b[id].push_back(t);
    sub_b_time[id].push_back(cycle + $urandom_range(max_latency, min_latency));
  endfunction

  function automatic void sub_reset();
    sub_rd.delete();
    sub_rd_time.delete();
    sub_aw_order.delete();
    sub_b.delete();
    sub_b_time.delete();
    ex_addr.delete();
    ex_bytes.delete();
    cur_r = null;
    sub_w_beat = 0;
    r_fired = 1'b0;
    b_fired = 1'b0;
  endfunction

  // Subordinate outputs for the next edge
  function automatic void sub_drive();
    int ready_ids[$];
    if (r_fired) axi_rsp.r_valid = 1'b0;
    if (b_fired) axi_rsp.b_valid = 1'b0;
    r_fired = 1'b0;
    b_fired = 1'b0;
    axi_rsp.ar_ready = !sub_stop && ($urandom_range(99) < ar_ready_pct);
    axi_rsp.aw_ready = !sub_stop && ($urandom_range(99) < aw_ready_pct);
    axi_rsp.w_ready = !sub_stop && sub_aw_order.size() != 0 && ($urandom_range(99) < w_ready_pct);
    if (!axi_rsp.r_valid) begin
      if (cur_r == null && !sub_stop) begin
        foreach (sub_rd[id]) begin
          if (sub_rd[id].size() != 0 && sub_rd_time[id][0] <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0) begin
          int id = ready_ids[$urandom_range(ready_ids.size()-1)];
          cur_r = sub_rd[id].pop_front();
          void'(sub_rd_time[id].pop_front());
          cur_r_beat = 0;
        end
      end
      if (cur_r != null && !sub_stop && $urandom_range(99) < r_valid_pct) begin
        logic [39:0] addr = beat_addr(cur_r, cur_r_beat);
        logic [31:0] lanes = lanes_of(cur_r, cur_r_beat);
        axi_rsp.r_valid = 1'b1;
        axi_rsp.r.id = TGT_ID_W'(cur_r.src * 256 + cur_r.axi_id);
        axi_rsp.r.data = {8{$urandom}};
        for (int lane = 0; lane < 32; lane++) begin
          if (lanes[lane]) axi_rsp.r.data[lane*8+:8] = mem_read((addr & ~40'd31) + 40'(lane));
        end
        if (cur_r.lock) axi_rsp.r.resp = RESP_EXOKAY;
        else if ($urandom_range(99) < err_pct)
          axi_rsp.r.resp = ($urandom_range(1) == 0) ? RESP_SLVERR : RESP_DECERR;
        else axi_rsp.r.resp = RESP_OKAY;
        axi_rsp.r.last = (cur_r_beat == cur_r.len);
      end
    end
    if (!axi_rsp.b_valid && !sub_stop && $urandom_range(99) < b_valid_pct) begin
      ready_ids.delete();
      foreach (sub_b[id]) begin
        if (sub_b[id].size() != 0 && sub_b_time[id][0] <= cycle) ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0) begin
        int id = ready_ids[$urandom_range(ready_ids.size()-1)];
        axi_rsp.b_valid = 1'b1;
        axi_rsp.b.id = TGT_ID_W'(id);
        axi_rsp.b.resp = sub_b[id][0].bresp;
      end
    end
  endfunction

  // Subordinate handshakes at the coming edge
  function automatic void sub_sample();
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      Txn t = match_ax(axi_req.ar, 1'b0);
      if (t != null) begin
        int id = t.src * 256 + t.axi_id;
        if (t.lock) begin
          ex_addr[id]  = t.addr;
          ex_bytes[id] = (1 << t.size) * (t.len + 1);
        end
        sub_rd[id].push_back(t);
        sub_rd_time[id].push_back(cycle + $urandom_range(max_latency, min_latency));
      end
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      Txn t = match_ax(axi_req.aw, 1'b1);
      if (t != null) sub_aw_order.push_back(t);
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      Txn t = sub_aw_order[0];
      logic [31:0] strb = t.wstrb[sub_w_beat];
      if (axi_req.w.strb != strb) begin
        fail($sformatf(
             "W tag %0d beat %0d strobes %h, expected %h", t.tag, sub_w_beat, axi_req.w.strb, strb
             ));
      end
      for (int lane = 0; lane < 32; lane++) begin
        if (strb[lane] && axi_req.w.data[lane*8+:8] != t.wdata[sub_w_beat][lane*8+:8]) begin
          fail($sformatf("W tag %0d beat %0d lane %0d data differs", t.tag, sub_w_beat, lane));
          break;
        end
      end
      if (axi_req.w.last != (sub_w_beat == t.len)) begin
        fail($sformatf("W tag %0d beat %0d WLAST wrong", t.tag, sub_w_beat));
      end
      if (sub_w_beat == t.len) begin
        void'(sub_aw_order.pop_front());
        sub_w_beat = 0;
        sub_write_done(t);
      end else begin
        sub_w_beat++;
      end
    end
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      cur_r.rdata.push_back(axi_rsp.r.data);
      cur_r.rresp.push_back(axi_rsp.r.resp);
      r_beats_seen++;
      if (axi_rsp.r.last) cur_r = null;
      else cur_r_beat++;
      r_fired = 1'b1;
    end
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      int id = int'(axi_rsp.b.id);
      Txn t = sub_b[id].pop_front();
      void'(sub_b_time[id].pop_front());
      t.b_done = 1'b1;
      b_fired  = 1'b1;
    end
  endfunction

  // Check one response packet against the reference
  function automatic void check_response(int cls, flit_t flits[$]);
    head_t head = payload_to_head(flits[0].payload);
    int key = int'(head.dst) * 256 + int'(head.tag);
    Txn t;
    bit error_answer;
    responses++;
    if (!live.exists(key)) begin
      fail($sformatf("response to node %0d tag %0d matches no request", head.dst, head.tag));
      return;
    end
    t = live[key];
    live.delete(key);
    if (head.src != node_t'(NODE_ID) || head.tclass != traffic_class_e'(t.cls) ||
        head.axi_id != 8'(t.axi_id) || head.mtype != (t.write ? MSG_WR_RSP : MSG_RD_RSP)) begin
      fail($sformatf("response head fields wrong for tag %0d", t.tag));
    end
    if (cls != t.cls) fail($sformatf("response tag %0d on the wrong class stream", t.tag));
    if (t.write) begin
      if (flits.size() != 1) fail($sformatf("write response tag %0d has data flits", t.tag));
      if (t.may_answer && head.side[1:0] == RESP_SLVERR && !t.b_done) begin
        t.answered = 1'b1;
        answered_count++;
      end else if (!t.b_done) begin
        fail($sformatf("write response tag %0d before its B", t.tag));
      end else if (head.side[1:0] != t.bresp) begin
        fail($sformatf(
             "write response tag %0d code %0d, expected %0d", t.tag, head.side[1:0], t.bresp));
      end
      if (t.expect_ex && head.side[1:0] != t.ex_code) begin
        fail($sformatf(
             "exclusive write tag %0d code %0d, expected %0d", t.tag, head.side[1:0], t.ex_code));
      end
      return;
    end
    if (flits.size() != flits_of(t) + 1 || head.data_flits != 3'(flits_of(t))) begin
      fail($sformatf(
           "read response tag %0d has %0d flits, expected %0d", t.tag, flits.size() - 1, flits_of(t)
           ));
      return;
    end
    error_answer = t.may_answer;
    for (int k = 0; k < flits_of(t); k++) begin
      if (flits[k+1].payload != '0) error_answer = 1'b0;
      for (int word = 0; word < 8; word++) begin
        if (side_resp(head.side, k, word) != RESP_SLVERR) error_answer = 1'b0;
      end
    end
    if (error_answer && t.rdata.size() != t.len + 1) begin
      t.answered = 1'b1;
      answered_count++;
      return;
    end
    if (t.rdata.size() != t.len + 1) begin
      fail($sformatf(
           "read response tag %0d before its data (%0d of %0d beats)",
           t.tag,
           t.rdata.size(),
           t.len + 1
           ));
      return;
    end
    for (int k = 0; k < flits_of(t); k++) begin
      for (int word = 0; word < 8; word++) begin
        int rank = -1;
        logic [1:0] code;
        for (int beat = 0; beat <= t.len; beat++) begin
          if (flit_of(
                  t, beat
              ) == k && lanes_of(
                  t, beat
              ) [word*4+:4] != 0 && rank_of(
                  t.rresp[beat]
              ) > rank) begin
            rank = rank_of(t.rresp[beat]);
            code = t.rresp[beat];
          end
        end
        if (rank >= 0 && side_resp(head.side, k, word) != code) begin
          fail($sformatf(
               "read tag %0d flit %0d word %0d code %0d, expected %0d",
               t.tag,
               k,
               word,
               side_resp(
                   head.side, k, word
               ),
               code
               ));
        end
      end
    end
    for (int k = 0; k < flits_of(t); k++) begin
      logic [31:0] touched = '0;
      for (int beat = 0; beat <= t.len; beat++) begin
        if (flit_of(t, beat) == k) touched = touched | lanes_of(t, beat);
      end
      for (int lane = 0; lane < 32; lane++) begin
        if (!touched[lane] && flits[k+1].payload[lane*8+:8] != 8'h00) begin
          fail($sformatf("read tag %0d flit %0d lane %0d not zero outside the beats", t.tag, k, lane
               ));
          return;
        end
      end
    end
    for (int beat = 0; beat <= t.len; beat++) begin
      int k = flit_of(t, beat);
      logic [31:0] lanes = lanes_of(t, beat);
      for (int lane = 0; lane < 32; lane++) begin
        if (lanes[lane] && flits[k+1].payload[lane*8+:8] != t.rdata[beat][lane*8+:8]) begin
          fail($sformatf(
               "read tag %0d beat %0d lane %0d data %h, expected %h",
               t.tag,
               beat,
               lane,
               flits[k+1].payload[lane*8+:8],
               t.rdata[beat][lane*8+:8]
               ));
          return;
        end
      end
    end
    if (t.lock) begin
      foreach (t.rresp[beat]) begin
        if (t.rresp[beat] != RESP_EXOKAY) fail("exclusive read not EXOKAY at the subordinate");
      end
    end
  endfunction

  // Drive every input for the coming edge
  task automatic drive();
    for (int cls = 0; cls < 2; cls++) begin
      if (req_fired[cls]) req_valid[cls] = 1'b0;
      req_fired[cls] = 1'b0;
      if (!req_valid[cls] && drv_flits[cls].size() != 0 && (drv_active[cls] || $urandom_range(
              99
          ) < req_valid_pct)) begin
        req_valid[cls] = 1'b1;
        req_flit[cls]  = drv_flits[cls][0];
      end
      rsp_ready[cls] = ($urandom_range(99) < rsp_ready_pct[cls]);
    end
    if (!tile_rst_sync_n) axi_rsp = '0;
    else sub_drive();
  endtask

  // Take every handshake of the coming edge
  task automatic sample ();
    if (rst_noc_n && (!tile_rst_sync_n || fenced)) begin
      foreach (live[key]) live[key].may_answer = 1'b1;
    end
    if (!tile_rst_sync_n && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)) begin
      fail("AXI valid driven during tile reset");
    end
    for (int cls = 0; cls < 2; cls++) begin
      if (req_valid[cls] && req_ready[cls]) begin
        drv_active[cls] = !drv_flits[cls][0].tail;
        void'(drv_flits[cls].pop_front());
        req_fired[cls] = 1'b1;
      end
      if (rsp_valid[cls] && rsp_ready[cls]) begin
        flit_t flit = rsp_flit[cls];
        if (flit.vc != vc_of(traffic_class_e'(cls), MSG_RESPONSE)) begin
          fail($sformatf("response flit on VC %0d in class %0d", flit.vc, cls));
        end
        if (flit.head != (col_flits[cls].size() == 0)) begin
          fail($sformatf("response flits not contiguous on class %0d", cls));
        end
        col_flits[cls].push_back(flit);
        if (flit.tail) begin
          check_response(cls, col_flits[cls]);
          col_flits[cls].delete();
        end
      end
    end
    if (tile_rst_sync_n) sub_sample();
  endtask

  // Drive after each edge and take the handshakes just before the next one
  initial begin
    forever begin
      @(posedge clk_noc);
      #1;
      cycle++;
      drive();
      #7;
      if (debug) begin
        $display(
            "%0d rst %b/%b req v%b r%b rsp v%b r%b ar %b/%b aw %b/%b w %b/%b r %b/%b b %b/%b live %0d",
            cycle, rst_noc_n, tile_rst_sync_n, req_valid, req_ready, rsp_valid, rsp_ready,
            axi_req.ar_valid, axi_rsp.ar_ready, axi_req.aw_valid, axi_rsp.aw_ready,
            axi_req.w_valid, axi_rsp.w_ready, axi_rsp.r_valid, axi_req.r_ready, axi_rsp.b_valid,
            axi_req.b_ready, live.size());
      end
      sample ();
    end
  end

  task automatic step();
    @(posedge clk_noc);
    #2;
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Send new chunks while fewer than the limit are live
  task automatic traffic(int count, int limit, int write_pct, logic [39:0] base, int region);
    int sent = 0;
    while (sent < count) begin
      if (live.size() < limit && drv_flits[0].size() < 12 && drv_flits[1].size() < 12) begin
        send(make_txn($urandom_range(99) < write_pct, $urandom_range(1), base, region));
        sent++;
      end
      step();
    end
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while ((live.size() != 0 || drv_flits[0].size() != 0 || drv_flits[1].size() != 0) &&
           waited < limit) begin
      step();
      waited++;
    end
    if (live.size() != 0) begin
      fail($sformatf("%0d requests without a response after %0d cycles", live.size(), limit));
      foreach (live[key]) begin
        $display("  live: src %0d tag %0d write %0d issued %0d", live[key].src, live[key].tag,
                 live[key].write, live[key].issued);
        break;
      end
    end
    run_cycles(50);
  endtask

  task automatic reset_all();
    rst_noc_n = 1'b0;
    tile_rst_sync_n = 1'b0;
    req_valid = '0;
    req_flit = '0;
    rsp_ready = '0;
    fence_clear = 1'b0;
    cfg.stall_limit = '0;
    axi_rsp = '0;
    run_cycles(5);
    rst_noc_n = 1'b1;
    tile_rst_sync_n = 1'b1;
  endtask

  // Cases
  task automatic case_random();
    traffic(4000, 96, 40, 40'h12_3400_0000, 1 << 16);
    drain(20000);
  endtask

  task automatic case_exclusive();
    Txn t;
    err_pct = 0;
    for (int round = 0; round < 40; round++) begin
      int src = $urandom_range(NUM_SRCS - 1);
      int axi_id = $urandom_range(7);
      int size = $urandom_range(5);
      int len = (1 << $urandom_range(3)) - 1;
      int total = (1 << size) * (len + 1);
      logic [39:0] addr;
      bit spoil = (round % 2) == 1;
      while (total > 128) begin
        len   = (len + 1) / 2 - 1;
        total = (1 << size) * (len + 1);
      end
      addr = 40'h20_0000_0000 + 40'(round * 256) + 40'($urandom_range(128 / total - 1) * total);
      t = make_exclusive(1'b0, src, axi_id, addr, size, len);
      send(t);
      drain(5000);
      if (spoil) begin
        t = make_txn(1'b1, 0, addr, 1);
        t.addr = addr;
        t.size = 2;
        t.burst = BURST_INCR;
        t.len = 0;
        t.axi_id = (axi_id + 2) % 8;
        t.cls = t.axi_id % 2;
        fill_wdata(t);
        t.wstrb[0] = lanes_of(t, 0);
        send(t);
        drain(5000);
      end
      t = make_exclusive(1'b1, src, axi_id, addr, size, len);
      t.expect_ex = 1'b1;
      t.ex_code = spoil ? RESP_OKAY : RESP_EXOKAY;
      send(t);
      drain(5000);
      t = make_exclusive(1'b0, src, axi_id, addr, size, len);
      t.lock = 1'b0;
      send(t);
      drain(5000);
    end
  endtask

  task automatic case_fence();
    int answered_before;
    cfg.stall_limit = 20'd64;
    traffic(200, 64, 40, 40'h00_0100_0000, 1 << 14);
    sub_stop = 1'b1;
    traffic(200, 64, 40, 40'h00_0100_0000, 1 << 14);
    if (!fenced) fail("target not fenced after the subordinate stopped");
    drain(20000);
    answered_before = answered_count;
    if (answered_count == 0) fail("no request answered while fenced");
    sub_stop = 1'b0;
    run_cycles(300);
    fence_clear = 1'b1;
    step();
    fence_clear = 1'b0;
    step();
    if (fenced) fail("fence not cleared");
    traffic(300, 64, 40, 40'h00_0100_0000, 1 << 14);
    drain(20000);
    if (answered_count != answered_before) fail("requests answered with SLVERR after the clear");
    $display("fence: %0d requests answered with SLVERR", answered_before);
  endtask

  task automatic case_tile_reset();
    int answered_before;
    Txn t;
    traffic(200, 64, 40, 40'h00_0200_0000, 1 << 14);
    tile_rst_sync_n = 1'b0;
    sub_reset();
    traffic(60, 64, 40, 40'h00_0200_0000, 1 << 14);
    drain(20000);
    if (answered_count == 0) fail("no request answered during tile reset");
    answered_before = answered_count;
    // Present a request in the first cycle after the release
    t = make_txn(1'b0, 0, 40'h00_0200_0000, 1 << 14);
    send(t);
    step();
    tile_rst_sync_n = 1'b1;
    traffic(300, 64, 40, 40'h00_0200_0000, 1 << 14);
    drain(20000);
    if (answered_count != answered_before) fail("requests answered with SLVERR after the reset");
    $display("tile reset: %0d requests answered with SLVERR", answered_before);
  endtask

  task automatic case_first_cycle();
    Txn t;
    int req_pct_saved;
    step();
    rst_noc_n = 1'b0;
    tile_rst_sync_n = 1'b0;
    req_pct_saved = req_valid_pct;
    req_valid_pct = 100;
    t = make_txn(1'b1, 1, 40'h00_0300_0000, 1 << 12);
    send(t);
    t = make_txn(1'b0, 0, 40'h00_0300_0000, 1 << 12);
    send(t);
    run_cycles(3);
    if (req_valid != 2'b11) fail("requests not presented during the reset");
    rst_noc_n = 1'b1;
    tile_rst_sync_n = 1'b1;
    req_valid_pct = req_pct_saved;
    drain(2000);
    if (answered_count != 0) fail("request after reset answered with SLVERR");
  endtask

  task automatic case_stream();
    longint start_cycle;
    int start_beats;
    real rate;
    ar_ready_pct = 100;
    r_valid_pct = 100;
    rsp_ready_pct = '{100, 100};
    req_valid_pct = 100;
    err_pct = 0;
    min_latency = 100;
    max_latency = 100;
    run_cycles(1);
    for (int count = 0; count < 600; count++) begin
      Txn t = make_txn(1'b0, 1, 40'h01_0000_0000 + 40'(count * 128), 1);
      t.size  = 5;
      t.len   = 3;
      t.burst = BURST_INCR;
      while (drv_flits[1].size() > 4) step();
      send(t);
      if (count == 200) begin
        start_cycle = cycle;
        start_beats = r_beats_seen;
      end
    end
    rate = real'(r_beats_seen - start_beats) / real'(cycle - start_cycle);
    drain(5000);
    $display(
        "FIGURE ni_targ_read_stream: %0.2f beats per cycle (target 0.67 at 100 cycles latency)",
        rate);
    if (rate < 0.67) fail($sformatf("read stream %0.2f beats per cycle", rate));
  endtask

  // Bulk responses blocked in the mesh must not hold back latency reads
  task automatic case_isolation();
    int bulk_live;
    int waited = 0;
    rsp_ready_pct = '{80, 0};
    for (int count = 0; count < 80; count++) begin
      Txn t = make_txn(1'b0, 1, 40'h03_0000_0000 + 40'(count * 128), 1);
      t.size  = 5;
      t.len   = 3;
      t.burst = BURST_INCR;
      send(t);
    end
    run_cycles(400);
    bulk_live = live.size();
    for (int count = 0; count < 60; count++) begin
      send(make_txn($urandom_range(1), 0, 40'h03_1000_0000, 1 << 12));
      run_cycles(4);
    end
    while (live.size() > bulk_live && waited < 3000) begin
      step();
      waited++;
    end
    if (live.size() != bulk_live) begin
      fail($sformatf(
           "%0d latency requests stuck behind blocked bulk responses", live.size() - bulk_live));
    end
    if (axi_req.r_ready !== 1'b1) fail("R channel not ready with bulk responses blocked");
    rsp_ready_pct = '{80, 80};
    drain(20000);
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    debug = $test$plusargs("debug");
    $display("case %s", case_name);
    for (int src = 0; src < NUM_SRCS; src++) next_tag[src] = $urandom_range(255);
    drv_active = '{default: 1'b0};
    reset_all();
    case (case_name)
      "random": case_random();
      "exclusive": case_exclusive();
      "fence": case_fence();
      "tile_reset": case_tile_reset();
      "first_cycle": case_first_cycle();
      "stream": case_stream();
      "isolation": case_isolation();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    $display("%0d responses checked, %0d errors", responses, errors);
    if (errors == 0 && responses != 0) $display("PASS ni_targ_%s", case_name);
    else $display("FAIL ni_targ_%s", case_name);
    $finish;
  end

endmodule
