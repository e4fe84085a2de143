// Target network interface testbench

module tb_ni_targ;
  import wp_pkg::*;
  import wp_axi_pkg::*;

  parameter int unsigned RD_ENTRIES = 64;
  parameter int unsigned WR_ENTRIES = 32;
  localparam int unsigned NODE_ID = 7;
  localparam int unsigned NUM_SRCS = 4;
  localparam int unsigned FENCE_DELAY = 4;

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
  // The subordinate is attached directly, so the port acknowledges its fence at once
  logic port_fence;
  logic fenced;
  handshake_t count_view;

  always #5 clk_noc = ~clk_noc;

  // Initiator cycle counter, running from the network reset
  longint net_time;

  always @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) net_time <= 0;
    else net_time <= net_time + 1;
  end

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
      .node_ni_count_port (count_view),
      .node_ni_req_valid  (req_valid),
      .node_ni_req_flit   (req_flit),
      .ni_node_req_ready  (req_ready),
      .ni_node_rsp_valid  (rsp_valid),
      .ni_node_rsp_flit   (rsp_flit),
      .node_ni_rsp_ready  (rsp_ready),
      .regs_ni_cfg        (cfg),
      .regs_ni_fence_clear(fence_clear),
      .ni_regs_fenced     (fenced),
      .ni_port_fence      (port_fence),
      .port_ni_fenced     (port_fence),
      .port_ni_idle       (1'b1)
  );

  // Port where the fence counts look. Behind the converter every 64-bit beat moves in the cycle
  // it is offered, four to a 32-byte beat, and an AR or AW reaches the 64-bit side one cycle after
  // its 256-bit handshake.
  always_comb begin
    count_view = '{
        aw_valid: axi_req.aw_valid,
        aw_ready: axi_rsp.aw_ready,
        w_valid: axi_req.w_valid,
        w_ready: axi_rsp.w_ready,
        b_valid: axi_rsp.b_valid,
        b_ready: axi_req.b_ready,
        ar_valid: axi_req.ar_valid,
        ar_ready: axi_rsp.ar_ready,
        r_valid: axi_rsp.r_valid,
        r_ready: axi_req.r_ready
    };
    if (dwc_pattern) begin
      count_view.ar_valid = dwc_ar_taken;
      count_view.ar_ready = 1'b1;
      count_view.aw_valid = dwc_aw_taken;
      count_view.aw_ready = 1'b1;
      count_view.w_valid = axi_req.w_valid && dwc_w_open;
      count_view.w_ready = 1'b1;
      count_view.r_valid = dwc_r_active;
      count_view.r_ready = !axi_rsp.r_valid || axi_req.r_ready;
    end
  end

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
    int age_at_send;
    logic [255:0] wdata[$];
    logic [31:0] wstrb[$];
    logic [255:0] rx_data[$];
    logic [31:0] rx_strb[$];
    bit issued;
    logic [255:0] rdata[$];
    logic [1:0] rresp[$];
    bit b_done;
    logic [1:0] bresp;
    bit may_answer;
    bit must_complete;
    bit answered;
    bit expect_ex;
    logic [1:0] ex_code;
    longint sent_cycle;
    bit responded;
    bit taken_in_reset;
    bit taken_fenced;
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
  int w_period = 0;
  int w_beats_allowed = -1;
  bit debug = 1'b0;

  // Width converter pattern at the 256-bit port
  bit dwc_pattern = 1'b0;
  bit dwc_ar_next = 1'b0;
  bit dwc_aw_next = 1'b0;
  bit dwc_ar_taken = 1'b0;
  bit dwc_aw_taken = 1'b0;
  bit dwc_w_open = 1'b0;
  bit dwc_r_active = 1'b0;
  int dwc_w_lane = 0;
  int dwc_r_lane = 0;

  // Fence reference
  bit fenced_last = 1'b0;
  bit fence_strict = 1'b0;
  int wait_count[2] = '{0, 0};
  int fence_count[2] = '{0, 0};
  int head_cycles[2] = '{0, 0};
  int longest_head_wait = 0;
  int reads_open = 0;
  int writes_open = 0;
  bit held_last = 1'b0;
  bit moved_last = 1'b0;
  int max_wait = 0;
  bit age_trip_pending = 1'b0;
  longint age_trip_cycle = -100;
  int age_trips = 0;
  int fence_rises = 0;
  longint fence_rise_cycle = -1;
  longint last_activity = 0;
  longint max_gap = 0;
  Txn probe;
  bit probe_waiting = 1'b0;
  int probe_wait = 0;
  int probe_max_wait = -1;

  // Address order at the subordinate
  bit record_order = 1'b0;
  Txn ar_seen[$];
  Txn aw_seen[$];

  // Scoreboard. Later chunks of a write wait behind the first one live under their shared tag.
  Txn live[int];
  Txn same_tag[int][$];
  Txn exp_ar[int][$];
  Txn exp_aw[int][$];
  int next_tag[NUM_SRCS];
  int responses = 0;
  int answered_count = 0;
  int completed_across = 0;

  // Request drivers
  flit_t drv_flits[2][$];
  Txn drv_heads[2][$];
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
  bit last_taken = 1'b0;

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
    int key = t.src * 256 + t.tag;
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
    head.inject_time = 16'(net_time - longint'(t.age_at_send));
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
    drv_heads[t.cls].push_back(t);
    if (t.write) begin
      for (int k = 0; k < nflits; k++) begin
        flit.head = 1'b0;
        flit.tail = (k == nflits - 1);
        flit.payload = data[k];
        drv_flits[t.cls].push_back(flit);
      end
    end
    t.sent_cycle = cycle;
    if (t.write && live.exists(key) && live[key].write && live[key].axi_id == t.axi_id) begin
      same_tag[key].push_back(t);
    end else begin
      live[key] = t;
    end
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
          if (t.rx_strb[beat][lane]) mem[window+40'(lane)] = t.rx_data[beat][lane*8+:8];
        end
      end
    end
    sub_b[id].push_back(t);
    sub_b_time[id].push_back(cycle + $urandom_range(max_latency, min_latency));
  endfunction

  function automatic void sub_reset();
    reads_open  = 0;
    writes_open = 0;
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
    axi_rsp.w_ready = !sub_stop && sub_aw_order.size() != 0 && w_beats_allowed != 0 &&
        ((w_period != 0) ? (cycle % w_period == 0) : ($urandom_range(99) < w_ready_pct));
    if (dwc_pattern) axi_rsp.w_ready = sub_aw_order.size() != 0 && dwc_w_lane == 3;
    dwc_ar_taken = dwc_ar_next;
    dwc_aw_taken = dwc_aw_next;
    dwc_w_open = sub_aw_order.size() != 0;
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
      // Behind the converter, three 64-bit beats arrive before the one that completes the beat
      if (cur_r != null && !sub_stop && dwc_pattern && dwc_r_lane < 3) begin
        dwc_r_lane++;
      end else if (cur_r != null && !sub_stop && $urandom_range(99) < r_valid_pct) begin
        logic [39:0] addr = beat_addr(cur_r, cur_r_beat);
        logic [31:0] lanes = lanes_of(cur_r, cur_r_beat);
        dwc_r_lane = 0;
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
    dwc_r_active = dwc_pattern && (axi_rsp.r_valid || dwc_r_lane != 0);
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
        if (record_order) ar_seen.push_back(t);
      end
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      Txn t = match_ax(axi_req.aw, 1'b1);
      if (t != null) sub_aw_order.push_back(t);
      if (t != null && record_order) aw_seen.push_back(t);
    end
    if ((axi_req.ar_valid && axi_rsp.ar_ready) || (axi_req.aw_valid && axi_rsp.aw_ready) ||
        (axi_req.w_valid && axi_rsp.w_ready) || (axi_rsp.r_valid && axi_req.r_ready) ||
        (axi_rsp.b_valid && axi_req.b_ready)) begin
      last_activity = cycle;
    end

    // Track the requests the subordinate still owes a response
    if (axi_req.ar_valid && axi_rsp.ar_ready) reads_open++;
    if (axi_req.aw_valid && axi_rsp.aw_ready) writes_open++;
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) reads_open--;
    if (axi_rsp.b_valid && axi_req.b_ready) writes_open--;
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      Txn t = sub_aw_order[0];
      logic [31:0] strb = t.wstrb[sub_w_beat];
      if (w_beats_allowed > 0) w_beats_allowed--;
      t.rx_data.push_back(axi_req.w.data);
      t.rx_strb.push_back(axi_req.w.strb);
      // A write answered during a fence sends its remaining beats without strobes
      if (axi_req.w.strb != strb && !(axi_req.w.strb == '0 && t.may_answer)) begin
        fail($sformatf(
             "W tag %0d beat %0d strobes %h, expected %h", t.tag, sub_w_beat, axi_req.w.strb, strb
             ));
      end
      for (int lane = 0; lane < 32; lane++) begin
        if (axi_req.w.strb[lane] && axi_req.w.data[lane*8+:8] != t.wdata[sub_w_beat][lane*8+:8])
        begin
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
      // A last beat taken while the target is not fenced must complete its read
      if (axi_rsp.r.last) begin
        if (!cur_r.may_answer) cur_r.must_complete = 1'b1;
        last_taken = 1'b1;
      end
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
      if (!t.may_answer) t.must_complete = 1'b1;
      last_taken = 1'b1;
    end
  endfunction

  // Pick the chunk of a shared tag that a write response belongs to. The responses of one tag can
  // leave in any order, so an SLVERR goes to the oldest chunk that may have been answered and any
  // other code to the oldest chunk whose B carried it.
  function automatic Txn take_chunk(int key, head_t head);
    Txn group[$];
    Txn t;
    int pick = -1;
    logic [1:0] code = head.side[1:0];
    if (!same_tag.exists(key)) begin
      t = live[key];
      live.delete(key);
      return t;
    end
    group.push_back(live[key]);
    foreach (same_tag[key][index]) group.push_back(same_tag[key][index]);
    foreach (group[index]) begin
      if (pick < 0 && code == RESP_SLVERR && group[index].may_answer &&
          !group[index].must_complete) begin
        pick = index;
      end
    end
    foreach (group[index]) begin
      if (pick < 0 && group[index].b_done && group[index].bresp == code) pick = index;
    end
    if (pick < 0) pick = 0;
    t = group[pick];
    if (pick == 0) live[key] = same_tag[key].pop_front();
    else same_tag[key].delete(pick - 1);
    if (same_tag[key].size() == 0) same_tag.delete(key);
    return t;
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
    t = take_chunk(key, head);
    t.responded = 1'b1;
    if (head.src != node_t'(NODE_ID) || head.tclass != traffic_class_e'(t.cls) ||
        head.axi_id != 8'(t.axi_id) || head.mtype != (t.write ? MSG_WR_RSP : MSG_RD_RSP)) begin
      fail($sformatf("response head fields wrong for tag %0d", t.tag));
    end
    if (head.urgency != t.urgency) begin
      fail($sformatf("response tag %0d urgency %0d, request carried %0d", t.tag, head.urgency,
                     t.urgency));
    end
    if (cls != t.cls) fail($sformatf("response tag %0d on the wrong class stream", t.tag));
    if (t.write) begin
      if (flits.size() != 1) fail($sformatf("write response tag %0d has data flits", t.tag));
      // A fence can answer a write whose B is still in the interface's match stage
      if (t.may_answer && head.side[1:0] == RESP_SLVERR &&
          !(t.b_done && t.bresp == RESP_SLVERR)) begin
        if (t.must_complete) fail($sformatf("write tag %0d answered after its B was taken", t.tag));
        t.answered = 1'b1;
        answered_count++;
      end else if (!t.b_done) begin
        fail($sformatf("write response tag %0d before its B", t.tag));
      end else if (head.side[1:0] != t.bresp) begin
        fail($sformatf(
             "write response tag %0d code %0d, expected %0d", t.tag, head.side[1:0], t.bresp));
      end else if (t.must_complete && t.may_answer) begin
        completed_across++;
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
    // A fence can answer a read whose last beats are still in the interface's R pipeline
    if (error_answer) begin
      bit from_subordinate = (t.rdata.size() == t.len + 1);
      foreach (t.rresp[beat]) begin
        if (t.rresp[beat] != RESP_SLVERR) from_subordinate = 1'b0;
      end
      if (!from_subordinate) begin
        if (t.must_complete) begin
          fail($sformatf("read tag %0d answered after its last beat was taken", t.tag));
        end
        t.answered = 1'b1;
        answered_count++;
        return;
      end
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
    if (t.must_complete && t.may_answer) completed_across++;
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

  // Fence reference: while a head waits at its stream, each cycle in which the subordinate holds
  // back its work adds one and each other cycle with work at the subordinate takes one off. A
  // count past the stall limit fences. A cycle counts in the cycle after it, as the interface
  // registers it.
  function automatic void fence_model();
    int limit = int'(cfg.stall_limit);
    bit offered = count_view.ar_valid || count_view.aw_valid || count_view.w_valid;
    bit held = (count_view.ar_valid && !count_view.ar_ready) ||
        (count_view.aw_valid && !count_view.aw_ready) ||
        (count_view.w_valid && !count_view.w_ready) ||
        (!offered && (reads_open != 0 || writes_open != 0) && !count_view.r_valid &&
         !count_view.b_valid);
    if (fenced && !fenced_last) begin
      fence_rises++;
      fence_rise_cycle = cycle;
      if (limit == 0) fail("fenced with a stall limit of 0");
      if (fence_strict && !(cycle > age_trip_cycle && cycle - age_trip_cycle <= FENCE_DELAY)) begin
        fail("fenced without a request waiting longer than the stall limit");
      end
    end
    fenced_last = fenced;
    if (fenced || !rst_noc_n || !tile_rst_sync_n) begin
      age_trip_pending = 1'b0;
    end else if (age_trip_pending && cycle - age_trip_cycle >= FENCE_DELAY) begin
      fail($sformatf("not fenced %0d cycles after a request waited past the stall limit",
                     FENCE_DELAY));
      age_trip_pending = 1'b0;
    end
    if (live.size() != 0 && !fenced && cycle - last_activity > max_gap) begin
      max_gap = cycle - last_activity;
    end
    probe_waiting = 1'b0;
    for (int cls = 0; cls < 2; cls++) begin
      if (rst_noc_n && tile_rst_sync_n && !fenced && req_valid[cls] && req_flit[cls].head &&
          !req_ready[cls]) begin
        head_t head = payload_to_head(req_flit[cls].payload);
        head_cycles[cls]++;
        if (head_cycles[cls] > longest_head_wait) longest_head_wait = head_cycles[cls];
        if (held_last) wait_count[cls]++;
        else if (moved_last && wait_count[cls] > 0) wait_count[cls]--;
        if (limit == 0) fence_count[cls] = 0;
        else if (held_last) fence_count[cls]++;
        else if (moved_last && fence_count[cls] > 0) fence_count[cls]--;
        if (wait_count[cls] > max_wait) max_wait = wait_count[cls];
        if (probe != null && int'(head.src) == probe.src && int'(head.tag) == probe.tag) begin
          probe_waiting = 1'b1;
          probe_wait = wait_count[cls];
          if (probe_wait > probe_max_wait) probe_max_wait = probe_wait;
        end
        if (held_last && limit != 0 && fence_count[cls] > limit && !age_trip_pending) begin
          age_trip_pending = 1'b1;
          age_trip_cycle = cycle;
          age_trips++;
        end
      end else begin
        wait_count[cls]  = 0;
        fence_count[cls] = 0;
        head_cycles[cls] = 0;
      end
    end
    held_last  = rst_noc_n && held;
    moved_last = rst_noc_n && !held &&
        (offered || reads_open != 0 || writes_open != 0);
  endfunction

  // Take every handshake of the coming edge
  task automatic sample ();
    fence_model();
    if (rst_noc_n && (!tile_rst_sync_n || fenced)) begin
      foreach (live[key]) live[key].may_answer = 1'b1;
      foreach (same_tag[key, index]) same_tag[key][index].may_answer = 1'b1;
    end
    if (!tile_rst_sync_n && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)) begin
      fail("AXI valid driven during tile reset");
    end
    for (int cls = 0; cls < 2; cls++) begin
      if (req_valid[cls] && req_ready[cls]) begin
        if (drv_flits[cls][0].head) begin
          Txn t = drv_heads[cls].pop_front();
          t.taken_in_reset = !tile_rst_sync_n;
          t.taken_fenced = fenced;
        end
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
    if (dwc_pattern) begin
      dwc_ar_next = axi_req.ar_valid && axi_rsp.ar_ready;
      dwc_aw_next = axi_req.aw_valid && axi_rsp.aw_ready;
      if (count_view.w_valid) begin
        dwc_w_lane = (axi_req.w_valid && axi_rsp.w_ready) ? 0 : dwc_w_lane + 1;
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
  // Give up after 100 cycles per chunk on average, so that an interface that stops answering
  // fails the case on the cycle count instead of running into the wall-clock limit.
  task automatic traffic(int count, int limit, int write_pct, logic [39:0] base, int region);
    int sent = 0;
    int cycles = 0;
    while (sent < count) begin
      if (live.size() < limit && drv_flits[0].size() < 12 && drv_flits[1].size() < 12) begin
        send(make_txn($urandom_range(99) < write_pct, $urandom_range(1), base, region));
        sent++;
      end
      step();
      cycles++;
      if (cycles > 100 * count) begin
        fail($sformatf("watchdog: %0d of %0d chunks sent after %0d cycles", sent, count, cycles));
        break;
      end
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

  task automatic wait_until_taken(int limit);
    int waited = 0;
    while ((drv_flits[0].size() != 0 || drv_flits[1].size() != 0) && waited < limit) begin
      step();
      waited++;
    end
  endtask

  task automatic pulse_fence_clear();
    fence_clear = 1'b1;
    step();
    fence_clear = 1'b0;
    step();
    if (fenced) fail("fence not cleared");
  endtask

  // Give a chunk another source and a free tag of that source
  function automatic void retag(Txn t, int src);
    t.src = src;
    do begin
      next_tag[src] = (next_tag[src] + 1) % 256;
    end while (live.exists(
        src * 256 + next_tag[src]
    ));
    t.tag = next_tag[src];
  endfunction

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
    // Heads can wait about 200 cycles at a stream under this load, so the limit sits above that
    cfg.stall_limit = 20'd1024;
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

  // The no-progress count alone: every request is inside the interface when the subordinate stops
  task automatic case_fence_stall();
    int limit = 300;
    int waited = 0;
    int answered_before;
    cfg.stall_limit = 20'(limit);
    err_pct = 0;
    min_latency = 60;
    max_latency = 80;
    $display("fence_stall: 12 requests taken, then the subordinate stops");
    for (int count = 0; count < 12; count++) begin
      send(make_txn(count % 3 == 0, count % 2, 40'h00_0400_0000, 1 << 12));
    end
    wait_until_taken(200);
    run_cycles(5);
    sub_stop = 1'b1;
    while (!fenced && waited < 4 * limit) begin
      step();
      waited++;
    end
    step();
    if (!fenced) begin
      fail("not fenced after the subordinate stopped");
    end else if (fence_rise_cycle < last_activity + limit ||
                 fence_rise_cycle > last_activity + limit + FENCE_DELAY) begin
      fail($sformatf("fenced at cycle %0d, last transfer at cycle %0d, stall limit %0d",
                     fence_rise_cycle, last_activity, limit));
    end
    if (age_trips != 0) fail("a request waited at a stream, so the age condition could have fenced");
    $display("fence_stall: last transfer at cycle %0d, fenced at cycle %0d", last_activity,
             fence_rise_cycle);
    drain(5000);
    if (answered_count == 0) fail("no request answered while fenced");
    min_latency = 2;
    max_latency = 40;
    sub_stop = 1'b0;
    run_cycles(300);
    pulse_fence_clear();
    answered_before = answered_count;
    traffic(200, 64, 40, 40'h00_0400_0000, 1 << 12);
    drain(20000);
    if (answered_count != answered_before) fail("requests answered with SLVERR after the clear");
  endtask

  // A subordinate that takes one W beat per period keeps making progress, and the writes
  // waiting at the bulk stream fence it
  task automatic case_fence_age();
    int limit = 300;
    int sent = 0;
    int waited = 0;
    int answered_before;
    cfg.stall_limit = 20'(limit);
    fence_strict = 1'b1;
    err_pct = 0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    min_latency = 2;
    max_latency = 10;
    w_period = 100;
    $display("fence_age: 128-byte bulk writes, one W beat taken every %0d cycles, stall limit %0d",
             w_period, limit);
    while (!fenced && waited < 100 * limit) begin
      if (drv_flits[1].size() < 40) begin
        Txn t = make_txn(1'b1, 1, 40'h00_0500_0000 + 40'((sent % 64) * 128), 1);
        retag(t, 1);
        t.size  = 5;
        t.len   = 3;
        t.burst = BURST_INCR;
        fill_wdata(t);
        send(t);
        sent++;
      end
      step();
      waited++;
    end
    step();
    if (!fenced) fail("slow subordinate not fenced");
    if (age_trips == 0) fail("no request waited past the stall limit");
    if (max_gap >= limit) begin
      fail($sformatf("%0d cycles without a transfer, so the no-progress count could have fenced",
                     max_gap));
    end
    $display("fence_age: fenced at cycle %0d after %0d chunks, longest gap between transfers %0d",
             fence_rise_cycle, sent, max_gap);
    drain(2000);
    if (answered_count == 0) fail("no request answered while fenced");
    $display("fence_age: %0d requests answered with SLVERR, drained by cycle %0d", answered_count,
             cycle);
    w_period = 0;
    waited = 0;
    while (sub_aw_order.size() != 0 && waited < 20000) begin
      step();
      waited++;
    end
    run_cycles(100);
    pulse_fence_clear();
    answered_before = answered_count;
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    traffic(300, 64, 40, 40'h00_0500_0000, 1 << 14);
    drain(20000);
    if (answered_count != answered_before) fail("requests answered with SLVERR after the clear");
  endtask

  // Step one cycle, adding a bulk write every 16 cycles while the bulk stream is empty
  task automatic bulk_step(int waited, logic [39:0] write_base);
    if (waited % 16 == 0 && drv_flits[1].size() == 0) begin
      send(make_txn(1'b1, 1, write_base, 1 << 12));
    end
    step();
  endtask

  // Hold a latency read at its stream behind a blocked AR channel until it has waited hold
  // cycles
  task automatic probe_hold(logic [39:0] read_base, logic [39:0] write_base, int hold);
    int waited = 0;
    run_cycles(2);
    ar_ready_pct = 0;
    send(make_txn(1'b0, 0, read_base, 1 << 12));
    while (!axi_req.ar_valid && waited < 100) begin
      step();
      waited++;
    end
    for (int count = 0; count < 4; count++) send(make_txn(1'b0, 0, read_base, 1 << 12));
    probe = make_txn(1'b0, 0, read_base, 1 << 12);
    probe_max_wait = -1;
    send(probe);
    waited = 0;
    // Keep transfers going with bulk writes, so the stall counter never fences
    while (!(probe_waiting && probe_wait >= hold) && waited < hold + 200) begin
      bulk_step(waited, write_base);
      waited++;
    end
    if (!probe_waiting) fail("probe request not waiting at its stream");
  endtask

  // Open the AR channel and let the probe in
  task automatic probe_release();
    ar_ready_pct = 100;
    wait_until_taken(100);
    run_cycles(2 * FENCE_DELAY);
    probe = null;
    ar_ready_pct = 70;
  endtask

  // Hold the probe for release_wait cycles at one stall limit, then let it in
  task automatic probe_run(int limit, int release_wait);
    cfg.stall_limit = 20'(limit);
    probe_hold(40'h00_0600_0000, 40'h00_0610_0000, release_wait);
    probe_release();
    $display("fence_age_limit: stall limit %0d, probe waited %0d cycles, fenced %0d", limit,
             probe_max_wait, fenced);
  endtask

  task automatic case_fence_age_limit();
    int limit = 100;
    fence_strict = 1'b1;
    err_pct = 0;

    // Requests that were delayed in the mesh and are taken at once
    cfg.stall_limit = 20'(limit);
    for (int count = 0; count < 300; count++) begin
      Txn t = make_txn($urandom_range(1), $urandom_range(1), 40'h00_0600_0000, 1 << 12);
      t.age_at_send = $urandom_range(60000, 1000);
      while (drv_flits[0].size() > 4 || drv_flits[1].size() > 4 || live.size() > 24) step();
      send(t);
    end
    drain(5000);
    $display("fence_age_limit: 300 requests with inject_time 1,000 to 60,000 cycles old, longest wait %0d, fenced %0d",
             max_wait, fenced);
    if (max_wait > limit) fail($sformatf("a request waited %0d cycles at its stream", max_wait));
    if (fenced || fence_rises != 0) fail("fenced by requests that were taken at once");
    if (answered_count != 0) fail("requests answered with SLVERR");

    // Stall limit 0 turns off the condition
    probe_run(0, 1500);
    if (probe_max_wait < 1500) fail("probe did not wait 1500 cycles");
    if (fenced) fail("fenced with a stall limit of 0");
    drain(5000);
    if (answered_count != 0) fail("requests answered with SLVERR with a stall limit of 0");

    // A wait up to the limit does not fence
    probe_run(1000, 994);
    if (probe_max_wait < 994 || probe_max_wait > 1000) begin
      fail($sformatf("probe wait %0d not just below the limit", probe_max_wait));
    end
    if (fenced || fence_rises != 0) fail("fenced by a request that waited no longer than the limit");
    drain(5000);
    if (answered_count != 0) fail("requests answered with SLVERR below the limit");

    // One cycle past the limit fences
    probe_run(1000, 1001);
    if (!fenced) fail("not fenced by a request that waited longer than the stall limit");
    drain(5000);
    if (answered_count == 0) fail("no request answered while fenced");
    run_cycles(100);
    pulse_fence_clear();
    if (fence_rises != 1) fail($sformatf("%0d fences, expected 1", fence_rises));
  endtask

  // Hold the probe while the stall limit is 0, then write a non-zero limit and keep it waiting
  task automatic probe_limit_write(int wait_before, int new_limit, int wait_after);
    longint written;
    cfg.stall_limit = '0;
    probe_hold(40'h00_0700_0000, 40'h00_0710_0000, wait_before);
    cfg.stall_limit = 20'(new_limit);
    written = cycle;
    for (int waited = 0; waited < wait_after; waited++) bulk_step(waited, 40'h00_0710_0000);
    if (!probe_waiting) fail("probe request taken before the end of the wait");
    $display("fence_limit_zero: probe held %0d cycles at stall limit 0, then %0d at %0d, fenced %0d",
             wait_before, cycle - written, new_limit, fenced);
    probe_release();
  endtask

  // Counts held at zero while the stall limit is 0, so a limit written later starts them afresh
  task automatic case_fence_limit_zero();
    int limit = 1000;
    int waited = 0;
    longint written;
    int answered_before;
    fence_strict = 1'b1;
    err_pct = 0;

    // Intake count, first with a limit below the wait before the write
    probe_limit_write(1500, limit, 600);
    for (int round = 0; round < 3; round++) begin
      probe_limit_write(300, $urandom_range(20'hFFFFF, 4096), 200);
    end
    drain(5000);
    if (fence_rises != 0) fail("fenced after a non-zero stall limit was written");
    if (answered_count != 0) fail("requests answered with SLVERR");

    // No-progress count: the subordinate stops with reads outstanding while the limit is 0
    fence_strict = 1'b0;
    min_latency = 60;
    max_latency = 80;
    cfg.stall_limit = '0;
    $display("fence_limit_zero: 6 reads taken, then the subordinate stops at stall limit 0");
    for (int count = 0; count < 6; count++) begin
      send(make_txn(1'b0, count % 2, 40'h00_0720_0000, 1 << 12));
    end
    wait_until_taken(200);
    run_cycles(5);
    sub_stop = 1'b1;
    run_cycles(1500);
    if (fenced) fail("fenced with a stall limit of 0");
    cfg.stall_limit = 20'(limit);
    written = cycle;
    while (!fenced && waited < 2 * limit) begin
      step();
      waited++;
    end
    step();
    if (!fenced) begin
      fail("not fenced after the subordinate stopped");
    end else if (fence_rise_cycle < written + limit ||
                 fence_rise_cycle > written + limit + FENCE_DELAY) begin
      fail($sformatf("fenced at cycle %0d, stall limit %0d written at cycle %0d", fence_rise_cycle,
                     limit, written));
    end
    $display("fence_limit_zero: stall limit %0d written at cycle %0d, fenced at cycle %0d", limit,
             written, fence_rise_cycle);
    sub_stop = 1'b0;
    min_latency = 2;
    max_latency = 40;
    drain(5000);
    run_cycles(300);
    pulse_fence_clear();
    answered_before = answered_count;
    traffic(100, 32, 40, 40'h00_0720_0000, 1 << 12);
    drain(5000);
    if (answered_count != answered_before) fail("requests answered with SLVERR after the clear");
  endtask

  // Chunk of 32-byte INCR beats within its 128-byte block
  function automatic Txn make_wide_txn(bit write, int cls, logic [39:0] base, int region);
    Txn t = make_txn(write, cls, base, region);
    int room;
    t.size  = 5;
    t.burst = BURST_INCR;
    t.addr  = t.addr & ~40'd31;
    room = (128 - int'(t.addr[6:0])) / 32;
    t.len = $urandom_range((room < 4 ? room : 4) - 1);
    if (t.write) fill_wdata(t);
    return t;
  endfunction

  // A 64-bit subordinate behind the converter that takes every beat at once and sends R without
  // gaps. Latency-class reads and writes keep it busy while bulk heads wait behind their own slow
  // response stream.
  task automatic case_fence_dwc_rate();
    int limit = 150;
    int sent = 0;
    int cycles = 0;
    cfg.stall_limit = 20'(limit);
    fence_strict = 1'b1;
    dwc_pattern = 1'b1;
    err_pct = 0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    rsp_ready_pct = '{100, 2};
    min_latency = 2;
    max_latency = 2;
    $display("fence_dwc_rate: 400 latency reads and writes of 1 to 4 32-byte beats, stall limit %0d",
             limit);
    while (sent < 400 && cycles < 100 * 400) begin
      if (drv_flits[0].size() < 12) begin
        send(make_wide_txn($urandom_range(99) < 30, 0, 40'h00_0800_0000, 1 << 14));
        sent++;
      end
      if (drv_flits[1].size() < 4) send(make_wide_txn(1'b0, 1, 40'h00_0810_0000, 1 << 14));
      step();
      cycles++;
    end
    rsp_ready_pct = '{100, 100};
    drain(20000);
    $display("fence_dwc_rate: %0d cycles, longest head wait %0d cycles, longest count %0d, fenced %0d",
             cycles, longest_head_wait, max_wait, fence_rises);
    if (fence_rises != 0) fail("healthy subordinate behind the converter fenced");
    if (answered_count != 0) fail("requests answered with SLVERR");
    if (longest_head_wait <= 2 * limit) fail("no head waited longer than twice the stall limit");
  endtask

  // Stall W after two beats of a four-beat write until the target is fenced, and note the
  // memory bytes of the burst before it
  task automatic stall_write_until_fence(string name, logic [39:0] base, int limit,
                                         output Txn first, output int taken,
                                         output logic [7:0] expected[int]);
    int waited = 0;
    cfg.stall_limit = 20'(limit);
    err_pct = 0;
    for (int offset = 0; offset < 128; offset++) expected[offset] = mem_read(base + 40'(offset));
    first = make_txn(1'b1, 0, base, 1);
    first.size  = 5;
    first.len   = 3;
    first.burst = BURST_INCR;
    fill_wdata(first);
    w_beats_allowed = 2;
    send(first);
    $display("%s: 4-beat write, WREADY stops after 2 beats, stall limit %0d", name, limit);
    while (!fenced && waited < 4 * limit) begin
      step();
      waited++;
    end
    if (!fenced) fail("not fenced with WREADY stalled");
    taken = first.rx_strb.size();
    drain(2000);
    if (!first.answered) fail("stalled write not answered with SLVERR");
  endtask

  // Let W run again and check the strobes of every beat of the stalled write
  task automatic release_stalled_write(string name, Txn first, int taken,
                                       inout logic [7:0] expected[int]);
    int waited = 0;
    w_beats_allowed = -1;
    while ((sub_aw_order.size() != 0 || sub_b.exists(first.src * 256 + first.axi_id) &&
            sub_b[first.src*256+first.axi_id].size() != 0) && waited < 2000) begin
      step();
      waited++;
    end
    if (first.rx_strb.size() != 4) fail($sformatf("%0d W beats of 4", first.rx_strb.size()));
    foreach (first.rx_strb[beat]) begin
      // The beat on the channel at the fence stays as it was, later ones carry no strobes
      logic [31:0] want = (beat <= taken) ? first.wstrb[beat] : 32'd0;
      if (first.rx_strb[beat] != want) begin
        fail($sformatf("W beat %0d strobes %h, expected %h", beat, first.rx_strb[beat], want));
      end
      for (int lane = 0; lane < 32; lane++) begin
        if (want[lane]) expected[beat*32+lane] = first.wdata[beat][lane*8+:8];
      end
    end
    $display("%s: %0d beats sent with strobes, %0d after the fence without", name, taken + 1,
             3 - taken);
  endtask

  // Read the 128 bytes of the stalled burst back and compare them
  task automatic check_read_back(logic [39:0] base, logic [7:0] expected[int]);
    Txn check;
    check = make_txn(1'b0, 0, base, 1);
    check.size  = 5;
    check.len   = 3;
    check.burst = BURST_INCR;
    send(check);
    drain(2000);
    if (check.rdata.size() != 4) begin
      fail("read-back incomplete");
    end else begin
      for (int offset = 0; offset < 128; offset++) begin
        if (check.rdata[offset/32][(offset%32)*8+:8] != expected[offset]) begin
          fail($sformatf("memory byte %0d reads %h, expected %h", offset,
                         check.rdata[offset/32][(offset%32)*8+:8], expected[offset]));
          break;
        end
      end
    end
  endtask

  // WREADY stalls in mid-burst until the fence: the burst completes without strobes
  task automatic case_fence_wstall();
    int taken;
    Txn first;
    Txn second;
    logic [7:0] expected[int];
    logic [39:0] base = 40'h00_0900_0000;
    stall_write_until_fence("fence_wstall", base, 200, first, taken, expected);
    run_cycles(50);
    release_stalled_write("fence_wstall", first, taken, expected);
    pulse_fence_clear();

    // Write part of the range again and read all of it back
    second = make_txn(1'b1, 0, base + 40'd32, 1);
    second.size  = 5;
    second.len   = 1;
    second.burst = BURST_INCR;
    fill_wdata(second);
    send(second);
    drain(2000);
    for (int beat = 0; beat <= 1; beat++) begin
      for (int lane = 0; lane < 32; lane++) begin
        if (second.wstrb[beat][lane]) expected[32+beat*32+lane] = second.wdata[beat][lane*8+:8];
      end
    end
    check_read_back(base, expected);
  endtask

  // Clear the fence while the W beats of an answered write are still stalled. The beats offered
  // after the fence carry no strobes, also those offered after the clear, because the write was
  // already answered with SLVERR.
  task automatic case_fence_clear_wstall();
    int taken;
    Txn first;
    logic [7:0] expected[int];
    logic [39:0] base = 40'h00_0a00_0000;
    stall_write_until_fence("fence_clear_wstall", base, 200, first, taken, expected);

    // Clear the fence with the remaining beats still held, then let W run
    pulse_fence_clear();
    run_cycles(20);
    release_stalled_write("fence_clear_wstall", first, taken, expected);
    if (fenced) fail("target fenced again after the clear");

    // Read the range back through the cleared target
    check_read_back(base, expected);
  endtask

  // Stop the subordinate under traffic until fenced, resume it, and clear with traffic running
  task automatic case_fence_clear();
    int limit = 2000;
    int waited = 0;
    int answered_before;
    int served_before;
    longint clear_cycle;
    cfg.stall_limit = 20'(limit);
    $display("fence_clear: traffic, subordinate stopped until fenced");
    traffic(300, 64, 40, 40'h00_0700_0000, 1 << 14);
    sub_stop = 1'b1;
    while (!fenced && waited < 3 * limit) begin
      if (live.size() < 64 && drv_flits[0].size() < 12 && drv_flits[1].size() < 12) begin
        send(make_txn($urandom_range(99) < 40, $urandom_range(1), 40'h00_0700_0000, 1 << 14));
      end
      step();
      waited++;
    end
    if (!fenced) fail("not fenced after the subordinate stopped");
    traffic(100, 64, 40, 40'h00_0700_0000, 1 << 14);
    sub_stop = 1'b0;
    traffic(100, 64, 40, 40'h00_0700_0000, 1 << 14);
    answered_before = answered_count;
    served_before = responses - answered_count;
    if (answered_before == 0) fail("no request answered while fenced");
    $display("fence_clear: %0d requests answered while fenced, clearing with %0d live",
             answered_before, live.size());
    fence_clear = 1'b1;
    clear_cycle = cycle;
    traffic(1, 64, 40, 40'h00_0700_0000, 1 << 14);
    fence_clear = 1'b0;
    traffic(400, 64, 40, 40'h00_0700_0000, 1 << 14);
    drain(20000);
    if (fenced || fence_rises != 1) fail("target fenced again after the clear");
    if (responses - answered_count - served_before < 400) begin
      fail($sformatf("%0d requests served after the clear",
                     responses - answered_count - served_before));
    end
    $display("fence_clear: cleared at cycle %0d, %0d answered in all, %0d served after the clear",
             clear_cycle, answered_count, responses - answered_count - served_before);
  endtask

  // Issue order of one class: most urgent first and oldest first among equals, never ahead of
  // an older request with the same AXI ID
  function automatic void urgency_order(Txn queued[$], ref Txn order[$], ref int passes,
                                        ref int holds);
    Txn rest[$] = queued;
    foreach (queued[younger]) begin
      for (int older = 0; older < younger; older++) begin
        if (queued[younger].urgency > queued[older].urgency) begin
          if (queued[younger].src == queued[older].src &&
              queued[younger].axi_id == queued[older].axi_id) begin
            holds++;
          end else begin
            passes++;
          end
        end
      end
    end
    while (rest.size() != 0) begin
      int best = -1;
      foreach (rest[index]) begin
        bit held = 1'b0;
        for (int older = 0; older < index; older++) begin
          if (rest[older].src == rest[index].src && rest[older].axi_id == rest[index].axi_id) begin
            held = 1'b1;
          end
        end
        if (!held && (best < 0 || rest[index].urgency > rest[best].urgency)) best = index;
      end
      order.push_back(rest[best]);
      rest.delete(best);
    end
  endfunction

  function automatic void compare_order(string channel, Txn expected[$], Txn seen[$]);
    if (seen.size() != expected.size()) begin
      fail($sformatf("%s: %0d bursts issued, expected %0d", channel, seen.size(), expected.size()));
      return;
    end
    foreach (expected[index]) begin
      if (seen[index] != expected[index]) begin
        fail($sformatf("%s burst %0d: tag %0d urgency %0d issued, expected tag %0d urgency %0d",
                       channel, index, seen[index].tag, seen[index].urgency, expected[index].tag,
                       expected[index].urgency));
        return;
      end
    end
  endfunction

  // Fill both classes' queues behind blocked AR and AW channels, then release them
  task automatic case_urgency();
    int passes = 0;
    int holds = 0;
    logic [39:0] base = 40'h00_0800_0000;
    err_pct = 0;
    for (int round = 0; round < 150; round++) begin
      Txn reads[2][$];
      Txn writes[2][$];
      Txn expect_ar[$];
      Txn expect_aw[$];
      Txn filler;
      int waited = 0;
      ar_ready_pct = 0;
      aw_ready_pct = 0;
      filler = make_txn(1'b0, 0, base, 1 << 12);
      send(filler);
      expect_ar.push_back(filler);
      // The filler write holds a bulk slot until its AW is taken
      filler = make_txn(1'b1, 1, base, 1 << 12);
      send(filler);
      expect_aw.push_back(filler);
      while (!(axi_req.ar_valid && axi_req.aw_valid) && waited < 200) begin
        step();
        waited++;
      end
      for (int cls = 0; cls < 2; cls++) begin
        bit kinds[$] = '{0, 0, 0, 0, 1};
        if (cls == 0) kinds.push_back(1'b1);
        kinds.shuffle();
        foreach (kinds[index]) begin
          Txn t = make_txn(kinds[index], cls, base, 1 << 12);
          int number = kinds[index] ? writes[cls].size() : reads[cls].size();
          if (round == 0) begin
            // Rising urgency on distinct IDs: issued in reverse arrival order
            retag(t, number % 2);
            t.axi_id = (number / 2) * 2 + cls;
            t.urgency = kinds[index] ? 2'(number * 3) : 2'(number);
          end else if (round == 1) begin
            // Rising urgency on one ID: issued in arrival order
            retag(t, 0);
            t.axi_id = cls;
            t.urgency = kinds[index] ? 2'(number * 3) : 2'(number);
          end else begin
            retag(t, $urandom_range(1));
            t.axi_id = $urandom_range(1) * 2 + cls;
          end
          send(t);
          if (kinds[index]) writes[cls].push_back(t);
          else reads[cls].push_back(t);
        end
      end
      wait_until_taken(200);
      run_cycles(4);
      if (drv_flits[0].size() != 0 || drv_flits[1].size() != 0) begin
        fail("requests not taken while the address channels were blocked");
      end
      for (int cls = 0; cls < 2; cls++) begin
        urgency_order(reads[cls], expect_ar, passes, holds);
        urgency_order(writes[cls], expect_aw, passes, holds);
      end
      ar_seen.delete();
      aw_seen.delete();
      record_order = 1'b1;
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      waited = 0;
      while ((ar_seen.size() < expect_ar.size() || aw_seen.size() < expect_aw.size()) &&
             waited < 500) begin
        step();
        waited++;
      end
      record_order = 1'b0;
      compare_order("AR", expect_ar, ar_seen);
      compare_order("AW", expect_aw, aw_seen);
      ar_ready_pct = 70;
      aw_ready_pct = 70;
      drain(5000);
      if (round % 50 == 49) $display("urgency: %0d rounds checked", round + 1);
    end
    $display("urgency: %0d urgency passes and %0d same-ID holds checked", passes, holds);
    if (passes == 0 || holds == 0) fail("urgency rounds exercised no pass or no same-ID hold");
  endtask

  // Make a chunk a 128-byte INCR read of one AXI ID at an aligned address
  function automatic Txn make_id_read(int src, int axi_id, logic [39:0] addr);
    Txn t = make_txn(1'b0, axi_id % 2, addr, 1);
    retag(t, src);
    t.axi_id = axi_id;
    t.addr = addr;
    t.burst = BURST_INCR;
    t.size = 5;
    t.len = 3;
    return t;
  endfunction

  task automatic wait_issued(string name, Txn t, int limit);
    int waited = 0;
    while (!t.issued && waited < limit) begin
      step();
      waited++;
    end
    if (!t.issued) begin
      fail($sformatf("%s: read tag %0d not issued within %0d cycles", name, t.tag, limit));
    end
  endtask

  // Late beats of an answered read arrive after the clear, while a younger read of the same
  // ID waits and another read holds the buffer that the answered read gave back
  task automatic case_fence_late();
    Txn first;
    Txn other;
    Txn second;
    int waited = 0;
    cfg.stall_limit = 20'd300;
    err_pct = 0;
    min_latency = 1000;
    max_latency = 1000;
    first = make_id_read(3, 5, 40'h00_0900_0000);
    send(first);
    wait_issued("fence_late", first, 200);
    min_latency = 2;
    max_latency = 20;
    $display("fence_late: read tag %0d of ID {3,5} issued, its data held for 1,000 cycles",
             first.tag);

    // Wait for the fence and the answer
    while (!first.answered && waited < 1000) begin
      step();
      waited++;
    end
    if (!fenced || !first.answered) fail("read not answered by the fence");

    // Clear with the limit off, because the younger read waits about 650 cycles for its data
    cfg.stall_limit = '0;
    pulse_fence_clear();
    $display("fence_late: answered and cleared at cycle %0d", cycle);

    // Park a read of another ID in the freed buffer, then issue the younger read
    rsp_ready_pct[0] = 0;
    other = make_id_read(2, 4, 40'h00_0900_1000);
    send(other);
    wait_issued("fence_late", other, 200);
    second = make_id_read(3, 5, 40'h00_0900_2000);
    send(second);
    wait_issued("fence_late", second, 200);
    if (first.rdata.size() != 0) fail("late beats returned before the younger read was issued");

    // Take the late beats while both reads are live
    waited = 0;
    while (first.rdata.size() <= first.len && waited < 1500) begin
      step();
      waited++;
    end
    if (first.rdata.size() <= first.len) fail("late beats of the answered read not returned");
    if (!live.exists(other.src * 256 + other.tag)) fail("parked read left before the late beats");
    $display("fence_late: late beats taken at cycle %0d, releasing the parked read", cycle);
    rsp_ready_pct[0] = 80;
    drain(3000);
    if (other.answered || second.answered) fail("read answered with SLVERR after the clear");
  endtask

  // Tile reset in each of the four cycles after a last R beat or a B is taken
  task automatic case_tile_reset_last();
    int answered_before;
    err_pct = 0;
    for (int round = 0; round < 32; round++) begin
      int offset = round % 4;
      bit write = ((round / 4) % 2) == 1;
      int waited = 0;
      for (int count = 0; count < 6; count++) begin
        send(make_txn(write, count % 2, 40'h00_0a00_0000, 1 << 12));
      end
      last_taken = 1'b0;
      while (!last_taken && waited < 2000) begin
        step();
        waited++;
      end
      if (!last_taken) fail($sformatf("round %0d: no response taken", round));
      run_cycles(offset);
      tile_rst_sync_n = 1'b0;
      sub_reset();
      run_cycles(8);
      tile_rst_sync_n = 1'b1;
      drain(5000);
      if (round % 8 == 7) begin
        $display("tile_reset_last: %0d rounds, %0d responses, %0d answered with SLVERR",
                 round + 1, responses, answered_count);
      end
    end
    $display("tile_reset_last: %0d responses completed by the subordinate across a reset",
             completed_across);
    if (answered_count == 0) fail("no request answered during the resets");
    if (completed_across < 16) fail("too few responses taken just before a reset");
    answered_before = answered_count;
    traffic(100, 32, 40, 40'h00_0a00_0000, 1 << 12);
    drain(5000);
    if (answered_count != answered_before) fail("requests answered with SLVERR after the resets");
  endtask

  // Make a 128-byte INCR write chunk of one AXI ID that carries a given tag
  function automatic Txn make_burst_chunk(int src, int axi_id, int tag, logic [39:0] addr);
    Txn t = make_id_read(src, axi_id, addr);
    t.write = 1'b1;
    t.tag = tag;
    fill_wdata(t);
    return t;
  endfunction

  // Complete bulk reads at the subordinate while the bulk response stream is held, so their
  // responses fill the output queue of the bulk sequencer and every later bulk answer waits
  task automatic park_bulk_reads(string name, int src, int count, logic [39:0] base);
    Txn parked[$];
    int waited = 0;
    bit done = 1'b0;
    for (int index = 0; index < count; index++) begin
      Txn t = make_id_read(src, 2 * index + 1, base + 40'(index * 128));
      send(t);
      parked.push_back(t);
    end
    while (!done && waited < 2000) begin
      done = 1'b1;
      foreach (parked[index]) begin
        if (parked[index].rdata.size() <= parked[index].len) done = 1'b0;
      end
      step();
      waited++;
    end
    run_cycles(10);
    if (!done) fail($sformatf("%s: parked bulk reads not complete at the subordinate", name));
    if (!rsp_valid[1]) fail($sformatf("%s: no bulk response waiting at the held stream", name));
    $display("%s: %0d bulk reads complete at the subordinate, bulk response stream held", name,
             count);
  endtask

  // Hold the current reset or fence until every queued bulk flit is taken, for at least 8 cycles
  task automatic take_bulk_flits(int limit);
    int waited = 0;
    while ((drv_flits[1].size() != 0 || waited < 8) && waited < limit) begin
      step();
      waited++;
    end
  endtask

  // Write chunks of one tag and ID on both sides of a tile reset, then a second write of the ID
  task automatic case_tile_reset_same_id();
    string name = "tile_reset_same_id";
    int src = 2;
    int axi_id = 5;
    logic [39:0] base = 40'h00_0b00_0000;
    Txn chunks[$];
    Txn second;
    Txn expected[$];
    Txn seen[$];
    int waited = 0;
    bit issued;
    err_pct = 0;
    req_valid_pct = 100;
    rsp_ready_pct = '{80, 0};
    aw_seen.delete();
    record_order = 1'b1;

    // Build one six-chunk bulk write
    chunks.push_back(make_id_read(src, axi_id, base));
    chunks[0].write = 1'b1;
    fill_wdata(chunks[0]);
    for (int index = 1; index < 6; index++) begin
      chunks.push_back(make_burst_chunk(src, axi_id, chunks[0].tag, base + 40'(index * 128)));
    end

    // Write the first two chunks at the subordinate
    send(chunks[0]);
    send(chunks[1]);
    while (!(chunks[0].b_done && chunks[1].b_done) && waited < 2000) begin
      step();
      waited++;
    end
    if (!(chunks[0].b_done && chunks[1].b_done)) fail("chunks 0 and 1 not written");
    $display("%s: chunks 0 and 1 of tag %0d ID {%0d,%0d} written, B taken by cycle %0d", name,
             chunks[0].tag, src, axi_id, cycle);
    park_bulk_reads(name, 0, 2, base + 40'h1000);

    // Fill the answer path during the reset, then send chunks 2 and 3
    tile_rst_sync_n = 1'b0;
    sub_reset();
    $display("%s: tile reset at cycle %0d", name, cycle);
    send(make_id_read(1, 1, base + 40'h2000));
    send(chunks[2]);
    send(chunks[3]);
    take_bulk_flits(200);
    for (int index = 2; index < 4; index++) begin
      if (!chunks[index].taken_in_reset) begin
        fail($sformatf("chunk %0d not taken during the reset", index));
      end
    end
    tile_rst_sync_n = 1'b1;
    $display("%s: reset released at cycle %0d with chunks 2 and 3 taken", name, cycle);

    // Send the rest of the burst and a second write of the ID while the answers wait
    send(chunks[4]);
    send(chunks[5]);
    second = make_burst_chunk(src, axi_id, 0, base + 40'h800);
    retag(second, src);
    send(second);
    waited = 0;
    issued = 1'b0;
    while (!issued && waited < 1000) begin
      step();
      waited++;
      issued = chunks[4].issued && chunks[5].issued && second.issued;
    end
    for (int index = 4; index < 6; index++) begin
      if (!chunks[index].issued) begin
        fail($sformatf("chunk %0d not issued while the reset answers were held", index));
      end
    end
    if (!second.issued) fail("second write not issued while the reset answers were held");
    $display("%s: %0d AWs of the ID seen by cycle %0d, releasing the bulk response stream", name,
             aw_seen.size(), cycle);

    // Release the responses and check each chunk
    rsp_ready_pct[1] = 80;
    drain(5000);
    record_order = 1'b0;
    foreach (chunks[index]) begin
      bit reset_time = (index == 2 || index == 3);
      if (!chunks[index].responded) fail($sformatf("chunk %0d got no response", index));
      if (reset_time && chunks[index].issued) begin
        fail($sformatf("chunk %0d arrived during the reset and was issued", index));
      end
      if (reset_time && !chunks[index].answered) begin
        fail($sformatf("chunk %0d arrived during the reset and got no SLVERR", index));
      end
      if (!reset_time && chunks[index].answered) begin
        fail($sformatf("chunk %0d answered with SLVERR instead of its B", index));
      end
      if (!reset_time) expected.push_back(chunks[index]);
    end
    if (!second.responded || second.answered) fail("second write not answered with its B");
    expected.push_back(second);
    foreach (aw_seen[index]) begin
      if (aw_seen[index].src == src && aw_seen[index].axi_id == axi_id) begin
        seen.push_back(aw_seen[index]);
      end
    end
    compare_order("AW of the ID", expected, seen);
    $display("%s: %0d writes of the ID issued in order, %0d answered with SLVERR", name,
             seen.size(), answered_count);
  endtask

  // Reads taken while the target answers everything and still waiting when that ends
  task automatic check_read_answers(string name, Txn reads[$], Txn fresh, string phase);
    int answered = 0;
    run_cycles(200);
    foreach (reads[index]) begin
      if (reads[index].issued) begin
        fail($sformatf("%s: read tag %0d taken %s was issued to the subordinate", name,
                       reads[index].tag, phase));
      end
    end
    $display("%s: %0d requests still waiting at cycle %0d, releasing the bulk response stream",
             name, live.size(), cycle);
    rsp_ready_pct[1] = 80;
    drain(5000);
    foreach (reads[index]) begin
      if (!reads[index].answered) begin
        fail($sformatf("%s: read tag %0d taken %s not answered with SLVERR", name,
                       reads[index].tag, phase));
      end else begin
        answered++;
      end
    end
    if (!fresh.issued || fresh.answered) begin
      fail($sformatf("%s: read sent afterwards not served by the subordinate", name));
    end
    $display("%s: %0d of %0d reads answered with SLVERR", name, answered, reads.size());
  endtask

  // Send five bulk reads of random shape and check that each was taken in the given state
  task automatic send_held_reads(string name, logic [39:0] base, bit fenced_state, ref Txn reads[$]);
    string state = fenced_state ? "while fenced" : "during the reset";
    for (int index = 0; index < 5; index++) begin
      Txn t = make_txn(1'b0, 1, base + 40'h1000, 1 << 12);
      retag(t, 1);
      reads.push_back(t);
      send(t);
    end
    take_bulk_flits(200);
    foreach (reads[index]) begin
      if (!(fenced_state ? reads[index].taken_fenced : reads[index].taken_in_reset)) begin
        fail($sformatf("%s: read tag %0d not taken %s", name, reads[index].tag, state));
      end
    end
  endtask

  // Reads that arrive during a tile reset and still wait at the interface after the release
  task automatic case_tile_reset_read_answer();
    string name = "tile_reset_read_answer";
    logic [39:0] base = 40'h00_0c00_0000;
    Txn reads[$];
    Txn fresh;
    err_pct = 0;
    req_valid_pct = 100;
    rsp_ready_pct = '{80, 0};
    park_bulk_reads(name, 0, 2, base);

    // Send five bulk reads during the reset
    tile_rst_sync_n = 1'b0;
    sub_reset();
    $display("%s: tile reset at cycle %0d", name, cycle);
    send_held_reads(name, base, 1'b0, reads);
    tile_rst_sync_n = 1'b1;
    $display("%s: reset released at cycle %0d", name, cycle);

    // Send one read of another source after the release
    fresh = make_id_read(3, 7, base + 40'h2000);
    send(fresh);
    check_read_answers(name, reads, fresh, "during the reset");
  endtask

  // Reads that arrive while the target is fenced and still wait there after the clear
  task automatic case_fence_read_answer();
    string name = "fence_read_answer";
    logic [39:0] base = 40'h00_0d00_0000;
    Txn reads[$];
    Txn trigger;
    Txn fresh;
    int waited = 0;
    err_pct = 0;
    req_valid_pct = 100;
    rsp_ready_pct = '{80, 0};
    park_bulk_reads(name, 0, 2, base);

    // Fence the target with a latency read behind a stopped subordinate
    cfg.stall_limit = 20'd100;
    sub_stop = 1'b1;
    trigger = make_id_read(3, 6, base + 40'h3000);
    send(trigger);
    while (!fenced && waited < 1000) begin
      step();
      waited++;
    end
    if (!fenced) fail($sformatf("%s: target not fenced", name));

    // Turn the counts off once the fence model has seen the rise
    step();
    cfg.stall_limit = '0;
    $display("%s: fenced at cycle %0d", name, cycle);

    // Send five bulk reads while fenced
    send_held_reads(name, base, 1'b1, reads);

    // Resume the subordinate, clear the fence and send one read of another source
    sub_stop = 1'b0;
    run_cycles(100);
    pulse_fence_clear();
    $display("%s: fence cleared at cycle %0d", name, cycle);
    fresh = make_id_read(2, 7, base + 40'h2000);
    send(fresh);
    check_read_answers(name, reads, fresh, "while fenced");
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
      "fence_stall": case_fence_stall();
      "fence_age": case_fence_age();
      "fence_age_limit": case_fence_age_limit();
      "fence_clear": case_fence_clear();
      "fence_wstall": case_fence_wstall();
      "fence_clear_wstall": case_fence_clear_wstall();
      "urgency": case_urgency();
      "fence_late": case_fence_late();
      "tile_reset_last": case_tile_reset_last();
      "fence_limit_zero": case_fence_limit_zero();
      "fence_dwc_rate": case_fence_dwc_rate();
      "tile_reset_same_id": case_tile_reset_same_id();
      "tile_reset_read_answer": case_tile_reset_read_answer();
      "fence_read_answer": case_fence_read_answer();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    $display("%0d responses checked, %0d errors, longest wait at a stream %0d cycles", responses,
             errors, max_wait);
    if (errors == 0 && responses != 0) $display("PASS ni_targ_%s", case_name);
    else $display("FAIL ni_targ_%s", case_name);
    $finish;
  end

endmodule
