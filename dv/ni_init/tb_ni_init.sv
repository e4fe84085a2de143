// Reorder buffer testbench

module tb_ni_init;

  import wp_pkg::*;
  import wp_axi_pkg::*;

  localparam node_table_t NodeTable = default_node_table(2, 2, 1'b0);
  localparam int NodeId = 2;
  localparam int Timeout = 400000;
  localparam logic [3:0] Threshold = 4'd8;
  localparam logic [TENANT_W-1:0] Tenant = 3'd1;
  localparam longint ReadPageError = 3;
  localparam longint WritePageError = 19;

  // Expected read burst
  class exp_read_c;
    logic [7:0] id;
    int cls;
    logic [255:0] data[$];
    logic [1:0] resp[$];
    int beat;
  endclass

  // Expected write response
  class exp_write_c;
    logic [7:0] id;
    int cls;
    logic [1:0] resp;
  endclass

  // Packet at the node
  class packet_c;
    flit_t flits[$];
    int cls;
    longint ready_cycle;
  endclass

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_noc_n;
  logic tile_rst_sync_n;
  ini256_req_t axi_req;
  ini256_rsp_t axi_rsp;
  logic [1:0] req_valid;
  flit_t [1:0] req_flit;
  logic [1:0] req_ready;
  logic [1:0] rsp_valid;
  flit_t [1:0] rsp_flit;
  logic [1:0] rsp_ready;
  ini_cfg_t cfg;
  fw_cfg_t fw;
  logic fw_written;
  logic drain_busy;
  err_event_t err;
  ini_stat_t stat;

  wp_ni_init #(
      .MESH_X(2),
      .MESH_Y(2),
      .NODE_TABLE(NodeTable),
      .HAS_REGULATORS(1'b1)
  ) dut (
      .clk_noc           (clk),
      .rst_noc_n         (rst_noc_n),
      .node_id           (node_t'(NodeId)),
      .tile_rst_sync_n   (tile_rst_sync_n),
      .tile_ni_axi_req   (axi_req),
      .ni_tile_axi_rsp   (axi_rsp),
      .ni_node_req_valid (req_valid),
      .ni_node_req_flit  (req_flit),
      .node_ni_req_ready (req_ready),
      .node_ni_rsp_valid (rsp_valid),
      .node_ni_rsp_flit  (rsp_flit),
      .ni_node_rsp_ready (rsp_ready),
      .regs_ni_cfg       (cfg),
      .regs_ni_fw        (fw),
      .regs_ni_fw_written(fw_written),
      .ni_regs_drain_busy(drain_busy),
      .ni_regs_err       (err),
      .ni_regs_stat      (stat)
  );

  // Knobs
  int ar_pct = 70;
  int aw_pct = 70;
  int w_pct = 80;
  int r_pct = 80;
  int b_pct = 80;
  int req_pct = 80;
  int rsp_pct = 80;
  int rsp_delay = 40;
  bit hold_rsp = 0;
  bit hold_w = 0;
  int w_budget = -1;
  bit [1:0] hold_req = 0;
  bit newest_first = 0;

  // Stimulus and expectations
  ini_ax_t ar_queue[$];
  ini_ax_t aw_queue[$];
  w256_t w_queue[$];
  exp_read_c read_exp[256][$];
  exp_write_c write_exp[256][$];
  packet_c pending[$];
  packet_c sending[2];
  int sending_index[2];
  flit_t collect[2][$];
  byte unsigned target_mem[longint];
  byte unsigned ref_mem[longint];

  longint cycle = 0;
  int errors = 0;
  int reads_accepted = 0;
  int writes_accepted = 0;
  int reads_done = 0;
  int writes_done = 0;
  int done_by_class[2] = '{0, 0};
  int stat_by_class[2] = '{0, 0};
  int err_by_kind[8] = '{default: 0};
  int request_packets = 0;
  int rd_packets = 0;
  int wr_packets = 0;
  int axi_active_in_reset = 0;
  string case_name;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Reference address decode of the 2x2 table
  function automatic int ref_node(logic [39:0] addr);
    if (addr[39]) return 0;
    if (addr[39:33] == 7'h00) return 1;
    if (addr[39:24] == 16'h4000) return 2;
    if (addr[39:24] == 16'h5000) return 3;
    return -1;
  endfunction

  function automatic byte unsigned pattern(longint addr);
    return byte'(addr ^ (addr >> 8) ^ (addr >> 16) ^ (addr >> 29) ^ 8'h5a);
  endfunction

  function automatic byte unsigned target_byte(longint addr);
    return target_mem.exists(addr) ? target_mem[addr] : pattern(addr);
  endfunction

  function automatic int class_of(ini_ax_t ax);
    return (ax.qos >= Threshold) ? 0 : 1;
  endfunction

  // AXI beat address
  function automatic longint beat_addr(ini_ax_t ax, int beat);
    longint bytes = 1 << ax.size;
    longint aligned = ax.addr & ~(bytes - 1);
    longint container = bytes * (ax.len + 1);
    longint base = ax.addr & ~(container - 1);
    if (ax.burst == BURST_FIXED) return ax.addr;
    if (ax.burst == BURST_WRAP) return base + ((ax.addr - base + beat * bytes) % container);
    return (beat == 0) ? ax.addr : aligned + beat * bytes;
  endfunction

  function automatic bit page_denied(longint addr);
    longint page = addr >> 12;
    if (!fw.enable) return 0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (fw.region[r].enable && page >= fw.region[r].base && page <= fw.region[r].limit &&
          fw.region[r].read_mask[Tenant])
        return 0;
    end
    return 1;
  endfunction

  // Expected read, built from the target memory at the AR handshake
  function automatic exp_read_c expect_read(ini_ax_t ax, bit denied);
    exp_read_c e = new();
    e.id   = ax.id;
    e.cls  = class_of(ax);
    e.beat = 0;
    for (int j = 0; j <= ax.len; j++) begin
      longint a = beat_addr(ax, j);
      longint bytes = 1 << ax.size;
      int low = int'(a & 31);
      int high = int'((a & ~(bytes - 1)) & 31) + int'(bytes) - 1;
      logic [255:0] data = '0;
      logic [1:0] resp;
      if (ref_node(ax.addr) < 0) resp = RESP_DECERR;
      else if (denied) resp = RESP_SLVERR;
      else if (((a >> 12) & 'hf) == ReadPageError) resp = RESP_SLVERR;
      else if (ax.lock) resp = RESP_EXOKAY;
      else resp = RESP_OKAY;
      if (resp != RESP_DECERR && !denied) begin
        for (int lane = low; lane <= high; lane++) begin
          data[lane*8+:8] = target_byte((a & ~longint'(31)) + lane);
        end
      end
      e.data.push_back(data);
      e.resp.push_back(resp);
    end
    return e;
  endfunction

  // Expected write: apply to the reference memory at the AW handshake
  function automatic exp_write_c expect_write(ini_ax_t ax, w256_t beats[$], bit denied);
    exp_write_c e = new();
    e.id  = ax.id;
    e.cls = class_of(ax);
    if (ref_node(ax.addr) < 0) e.resp = RESP_DECERR;
    else if (denied) e.resp = RESP_SLVERR;
    else if (((ax.addr >> 12) & 'h1f) == WritePageError) e.resp = RESP_SLVERR;
    else if (ax.lock) e.resp = RESP_EXOKAY;
    else e.resp = RESP_OKAY;
    if (e.resp != RESP_DECERR && e.resp != RESP_SLVERR) begin
      for (int j = 0; j <= ax.len; j++) begin
        longint a = beat_addr(ax, j);
        longint bytes = 1 << ax.size;
        int low = int'(a & 31);
        int high = int'((a & ~(bytes - 1)) & 31) + int'(bytes) - 1;
        for (int lane = low; lane <= high; lane++) begin
          if (beats[j].strb[lane]) ref_mem[(a&~longint'(31))+lane] = beats[j].data[lane*8+:8];
        end
      end
    end
    return e;
  endfunction

  // Target model: check a request packet and queue its response
  function automatic void serve(packet_c p);
    head_t h = payload_to_head(p.flits[0].payload);
    head_t r = '0;
    packet_c q = new();
    longint window = h.addr & ~longint'(127);
    longint bytes = 1 << h.size;
    int first_window;
    int beats = h.len + 1;
    logic [1:0] code;
    int last_window;
    request_packets++;
    if (int'(h.src) != NodeId) fail($sformatf("head src %0d", h.src));
    if (int'(h.dst) != ref_node(h.addr)) fail($sformatf("head dst %0d for %h", h.dst, h.addr));
    if (h.tenant != Tenant) fail("head tenant");
    if (h.qos[3] != (p.cls == 0)) fail("head qos class bit");
    if (h.tclass != traffic_class_e'(p.cls)) fail("head class");
    if (h.data_flits > 4 || h.data_flits == 0) fail($sformatf("data flits %0d", h.data_flits));
    first_window = (h.burst == BURST_WRAP) ?
        int'(((h.addr & ~(bytes * beats - 1)) >> 5) & 3) : int'((h.addr >> 5) & 3);
    last_window = first_window;
    for (int j = 0; j < beats; j++) begin
      ini_ax_t ax = '0;
      longint  a;
      ax.addr = h.addr;
      ax.len = h.len;
      ax.size = h.size;
      ax.burst = h.burst;
      a = beat_addr(ax, j);
      if ((a & ~longint'(127)) != window && h.burst != BURST_FIXED) fail("chunk leaves its window");
      if (((a >> 5) & 3) > last_window) last_window = int'((a >> 5) & 3);
    end
    if (h.burst == BURST_FIXED) begin
      if (int'(h.data_flits) != beats || beats > 4) fail("fixed chunk flits");
    end else if (int'(h.data_flits) != last_window - first_window + 1) begin
      fail($sformatf("data flits %0d, windows %0d..%0d", h.data_flits, first_window, last_window));
    end
    if (h.lock) code = RESP_EXOKAY;
    else code = RESP_OKAY;
    r.dst = h.src;
    r.src = h.dst;
    r.tclass = h.tclass;
    r.tag = h.tag;
    r.axi_id = h.axi_id;
    r.addr = h.addr;
    r.len = h.len;
    r.size = h.size;
    r.burst = h.burst;
    r.data_flits = h.data_flits;
    q.cls = p.cls;
    q.ready_cycle = cycle + $urandom_range(rsp_delay);
    if (h.mtype == MSG_RD_REQ) begin
      rd_packets++;
      if (p.flits.size() != 1) fail("read request with data flits");
      if (((h.addr >> 12) & 'hf) == ReadPageError) code = RESP_SLVERR;
      r.mtype = MSG_RD_RSP;
      for (int w = 0; w < 64; w++) r.side[w*2+:2] = code;
      q.flits.push_back('{vc: vc_of(h.tclass, MSG_RESPONSE), head: 1'b1, tail: 1'b0,
                        payload: head_to_payload(r)});
      for (int k = 0; k < h.data_flits; k++) begin
        logic [255:0] data;
        longint base = (h.burst == BURST_FIXED) ? (h.addr & ~longint'(31)) :
            window + (first_window + k) * 32;
        for (int lane = 0; lane < 32; lane++) data[lane*8+:8] = target_byte(base + lane);
        q.flits.push_back('{vc: vc_of(h.tclass, MSG_RESPONSE), head: 1'b0,
                          tail: (k == h.data_flits - 1), payload: data});
      end
    end else begin
      wr_packets++;
      if (p.flits.size() != h.data_flits + 1) fail("write packet length");
      if (((h.addr >> 12) & 'h1f) == WritePageError) code = RESP_SLVERR;
      for (int k = 0; k < h.data_flits && k + 1 < p.flits.size(); k++) begin
        longint base = (h.burst == BURST_FIXED) ? (h.addr & ~longint'(31)) :
            window + (first_window + k) * 32;
        for (int lane = 0; lane < 32; lane++) begin
          if (h.side[k*32+lane] && code != RESP_SLVERR) begin
            target_mem[base+lane] = p.flits[k+1].payload[lane*8+:8];
          end
        end
      end
      r.mtype = MSG_WR_RSP;
      r.side[1:0] = code;
      q.flits.push_back('{vc: vc_of(h.tclass, MSG_RESPONSE), head: 1'b1, tail: 1'b1,
                        payload: head_to_payload(r)});
    end
    pending.push_back(q);
  endfunction

  // Random legal burst
  function automatic ini_ax_t random_ax(bit write, int ids, int decode_err_pct);
    ini_ax_t ax = '0;
    longint bases[4] = '{64'h00_0000_0000, 64'h40_0000_0000, 64'h50_0000_0000, 64'h80_0000_0000};
    longint base = bases[$urandom_range(3)] + (write ? 64'h1_0000 : 64'h0);
    int kind = $urandom_range(11);
    int bytes;
    int offset;
    ax.id = 8'($urandom_range(ids - 1));
    ax.qos = 4'($urandom_range(15));
    ax.cache = 4'($urandom_range(15));
    ax.prot = 3'($urandom_range(7));
    ax.size = 3'($urandom_range(5));
    bytes = 1 << ax.size;
    offset = $urandom_range(4095);
    if (kind <= 6) begin
      int max_beats;
      ax.burst = BURST_INCR;
      ax.len = 8'(($urandom_range(9) < 6) ? $urandom_range(7) :
                  (($urandom_range(3) < 3) ? $urandom_range(31) : $urandom_range(255)));
      max_beats = (4096 - (offset & ~(bytes - 1))) / bytes;
      if (ax.len + 1 > max_beats) ax.len = 8'(max_beats - 1);
    end else if (kind <= 8) begin
      int choice = $urandom_range(3);
      ax.burst = BURST_WRAP;
      ax.len   = 8'((2 << choice) - 1);
      offset   = offset & ~(bytes - 1);
    end else if (kind == 9) begin
      ax.burst = BURST_FIXED;
      ax.len   = 8'($urandom_range(15));
      if ((offset & 31) + bytes > 32) offset = offset & ~(bytes - 1);
    end else begin
      int beats_log;
      ax.burst = BURST_INCR;
      ax.lock  = 1'b1;
      if (ax.size > 3) ax.size = 3'd3;
      bytes = 1 << ax.size;
      beats_log = $urandom_range(4);
      if (bytes << beats_log > 128) beats_log = 7 - int'(ax.size);
      ax.len = 8'((1 << beats_log) - 1);
      offset = offset & ~((bytes << beats_log) - 1);
    end
    ax.addr = 40'(base + (longint'($urandom_range(7)) << 12) + offset);
    if ($urandom_range(99) < decode_err_pct) ax.addr[39:32] = 8'h02;
    return ax;
  endfunction

  // Random write data for a burst
  task automatic queue_write(ini_ax_t ax);
    for (int j = 0; j <= ax.len; j++) begin
      w256_t w;
      for (int i = 0; i < 8; i++) w.data[i*32+:32] = $urandom;
      w.strb = {$urandom, $urandom} > 64'h2000_0000_0000_0000 ? 32'hffff_ffff : $urandom;
      w.last = (j == ax.len);
      w_queue.push_back(w);
    end
    aw_queue.push_back(ax);
  endtask

  // W beats of a queued write, kept for the reference model
  w256_t w_shadow[$];
  bit denied_next_write = 0;
  bit denied_reads = 0;

  // Drive every channel just after the falling edge, sample handshakes one step later
  logic ar_valid_q;
  logic aw_valid_q;
  logic w_valid_q;
  logic [1:0] rsp_valid_q = '0;

  initial begin
    axi_req = '0;
    req_ready = '0;
    rsp_valid = '0;
    rsp_flit = '0;
    ar_valid_q = 0;
    aw_valid_q = 0;
    w_valid_q = 0;
    forever begin
      @(negedge clk);
      cycle++;
      // Address and data channels
      if (!ar_valid_q && ar_queue.size() > 0 && $urandom_range(99) < ar_pct) ar_valid_q = 1;
      axi_req.ar_valid = ar_valid_q;
      if (ar_valid_q) axi_req.ar = ar_queue[0];
      if (!aw_valid_q && aw_queue.size() > 0 && $urandom_range(99) < aw_pct) aw_valid_q = 1;
      axi_req.aw_valid = aw_valid_q;
      if (aw_valid_q) axi_req.aw = aw_queue[0];
      if (!w_valid_q && w_queue.size() > 0 && !hold_w && w_budget != 0 && $urandom_range(
              99
          ) < w_pct)
        w_valid_q = 1;
      axi_req.w_valid = w_valid_q;
      if (w_valid_q) axi_req.w = w_queue[0];
      axi_req.r_ready = ($urandom_range(99) < r_pct);
      axi_req.b_ready = ($urandom_range(99) < b_pct);
      // Node side
      for (int c = 0; c < 2; c++) begin
        req_ready[c] = !hold_req[c] && ($urandom_range(99) < req_pct);
        if (sending[c] == null && !hold_rsp) begin
          // Set the pick on every pass, because an initializer in this static block runs once
          int pick;
          pick = -1;
          for (int i = 0; i < pending.size(); i++) begin
            if (pending[i].cls == c && pending[i].ready_cycle <= cycle) begin
              if (pick < 0 || newest_first || $urandom_range(3) == 0) pick = i;
            end
          end
          if (pick >= 0) begin
            sending[c] = pending[pick];
            sending_index[c] = 0;
            pending.delete(pick);
          end
        end
        if (!rsp_valid_q[c] && sending[c] != null && $urandom_range(99) < rsp_pct) begin
          rsp_valid_q[c] = 1'b1;
        end
        rsp_valid[c] = rsp_valid_q[c];
        if (rsp_valid_q[c]) rsp_flit[c] = sending[c].flits[sending_index[c]];
      end
      #1;
      sample ();
    end
  end

  task automatic sample ();
    if (!tile_rst_sync_n || !rst_noc_n) begin
      if (axi_rsp.ar_ready || axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.r_valid ||
          axi_rsp.b_valid)
        axi_active_in_reset++;
    end
    // AR
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      ini_ax_t ax = ar_queue.pop_front();
      read_exp[ax.id].push_back(expect_read(ax, denied_reads && page_denied(ax.addr)));
      reads_accepted++;
      ar_valid_q = 0;
    end
    // AW
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      ini_ax_t ax = aw_queue.pop_front();
      w256_t beats[$];
      for (int j = 0; j <= ax.len; j++) beats.push_back(w_shadow.pop_front());
      write_exp[ax.id].push_back(expect_write(ax, beats, denied_next_write));
      writes_accepted++;
      aw_valid_q = 0;
    end
    // W
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      void'(w_queue.pop_front());
      w_valid_q = 0;
      if (w_budget > 0) w_budget--;
    end
    // R
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      exp_read_c e;
      meter_tick(MeterR);
      if (read_exp[axi_rsp.r.id].size() == 0) begin
        fail($sformatf("R beat for ID %0d with nothing outstanding", axi_rsp.r.id));
      end else begin
        e = read_exp[axi_rsp.r.id][0];
        if (e.beat != 0 && r_last_cycle != cycle - 1) r_gaps++;
        r_last_cycle = cycle;
        if (axi_rsp.r.data !== e.data[e.beat])
          fail(
              $sformatf(
              "R data ID %0d beat %0d: %h expected %h", e.id, e.beat, axi_rsp.r.data, e.data[e.beat]
              ));
        if (axi_rsp.r.resp !== e.resp[e.beat])
          fail($sformatf(
               "R resp ID %0d beat %0d: %0d expected %0d",
               e.id,
               e.beat,
               axi_rsp.r.resp,
               e.resp[e.beat]
               ));
        if (axi_rsp.r.last !== (e.beat == e.data.size() - 1))
          fail($sformatf("RLAST ID %0d beat %0d", e.id, e.beat));
        e.beat++;
        if (e.beat == e.data.size()) begin
          void'(read_exp[axi_rsp.r.id].pop_front());
          reads_done++;
          done_by_class[e.cls]++;
        end
      end
    end
    // B
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      exp_write_c e;
      if (write_exp[axi_rsp.b.id].size() == 0) begin
        fail($sformatf("B for ID %0d with nothing outstanding", axi_rsp.b.id));
      end else begin
        e = write_exp[axi_rsp.b.id].pop_front();
        if (axi_rsp.b.resp !== e.resp)
          fail($sformatf("B resp ID %0d: %0d expected %0d", e.id, axi_rsp.b.resp, e.resp));
        writes_done++;
        done_by_class[e.cls]++;
      end
    end
    // Node streams
    for (int c = 0; c < 2; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        meter_tick(MeterRequest);
        collect[c].push_back(req_flit[c]);
        if (req_flit[c].head) model_head(c, payload_to_head(req_flit[c].payload));
        if (req_flit[c].head != (collect[c].size() == 1)) fail("head flit out of place");
        if (req_flit[c].vc != vc_of(traffic_class_e'(c), MSG_REQUEST)) fail("request VC");
        if (req_flit[c].tail) begin
          packet_c p = new();
          p.flits = collect[c];
          p.cls   = c;
          collect[c].delete();
          serve(p);
        end
      end
      if (rsp_valid[c] && rsp_ready[c]) begin
        meter_tick(MeterResponse);
        sending_index[c]++;
        rsp_valid_q[c] = 1'b0;
        if (sending_index[c] == sending[c].flits.size()) sending[c] = null;
      end
    end
    // Register events
    for (int c = 0; c < 2; c++) if (stat[c].done) stat_by_class[c]++;
    for (int c = 0; c < 2; c++) if (stat[c].stall) stall_by_class[c]++;
    if (err.valid) begin
      err_by_kind[err.kind]++;
      if (err.tenant != Tenant) fail("error event tenant");
    end
  endtask

  // Queue a write with its shadow beats
  task automatic issue_write(ini_ax_t ax);
    int first = w_queue.size();
    queue_write(ax);
    for (int j = first; j < w_queue.size(); j++) w_shadow.push_back(w_queue[j]);
  endtask

  function automatic int outstanding();
    int count = ar_queue.size() + aw_queue.size() + w_queue.size() + pending.size();
    for (int i = 0; i < 256; i++) count += read_exp[i].size() + write_exp[i].size();
    for (int c = 0; c < 2; c++) if (sending[c] != null) count++;
    return count;
  endfunction

  task automatic wait_idle(int limit);
    longint start = cycle;
    while (outstanding() != 0 && cycle - start < limit) @(negedge clk);
    if (outstanding() != 0) begin
      fail($sformatf("time-out with %0d items outstanding", outstanding()));
      $display("debug rd valid %h done %h first %h wait %h active %h rstate %0d",
               dut.rd_table_i.valid_q, dut.rd_table_i.sent_q, dut.rd_table_i.first_filled_q,
               dut.rd_table_i.wait_q, dut.rd_table_i.active_q, dut.rpath_i.state_q);
      $display("debug slots free %h filled %h inflight %h wr valid %h", dut.slots_i.free_q,
               dut.slots_i.filled_q, dut.slots_i.in_flight_q, dut.wr_table_i.valid_q);
      for (int e = 0; e < 32; e++)
      if (dut.wr_table_i.valid_q[e])
        $display(
            "debug wr %0d left %0d inflight %0d wait %0d sent %0d",
            e,
            dut.wr_table_i.chunks_left_q[e],
            dut.wr_table_i.in_flight_q[e],
            dut.wr_table_i.wait_q[e],
            dut.wr_table_i.b_sent_q[e]
        );
    end
    repeat (20) @(negedge clk);
  endtask

  // Drop every queued request and expectation at a tile reset
  task automatic forget_traffic();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    w_shadow.delete();
    ar_valid_q = 0;
    aw_valid_q = 0;
    w_valid_q  = 0;
    for (int i = 0; i < 256; i++) begin
      read_exp[i].delete();
      write_exp[i].delete();
    end
    ref_mem.delete();
  endtask

  task automatic pulse_fw();
    @(posedge clk);
    fw_written <= 1'b1;
    @(posedge clk);
    fw_written <= 1'b0;
  endtask

  task automatic allow_all();
    fw = '0;
    fw.enable = 1'b1;
    fw.region[0].enable = 1'b1;
    fw.region[0].base = '0;
    fw.region[0].limit = '1;
    fw.region[0].read_mask = '1;
    fw.region[0].write_mask = '1;
  endtask

  task automatic check_memory();
    foreach (ref_mem[a]) begin
      if (target_byte(a) != ref_mem[a]) begin
        fail($sformatf("memory %h: %h expected %h", a, target_byte(a), ref_mem[a]));
      end
    end
  endtask

  task automatic check_stats();
    repeat (20) @(negedge clk);
    for (int c = 0; c < 2; c++) begin
      if (stat_by_class[c] != done_by_class[c])
        fail($sformatf(
             "class %0d completions %0d counted %0d", c, done_by_class[c], stat_by_class[c]));
    end
  endtask

  // Regulator reference model, kept per class from the head flits seen at the node
  localparam longint MaxDebt = 128 * 16;

  longint net_time = 0;
  longint cfg_log_time[$];
  ini_cfg_t cfg_log[$];
  longint model_time[2] = '{0, 0};
  longint model_balance[2] = '{0, 0};
  bit model_enabled[2] = '{0, 0};
  longint inject_time_log[2][$];
  longint inject_bytes_log[2][$];
  int urgency_seen[2][4] = '{default: 0};

  // Transfers counted on one stream, with the cycles of the first and the last
  typedef struct {
    int count;
    longint first;
    longint last;
  } meter_t;

  localparam int MeterRequest = 0;
  localparam int MeterResponse = 1;
  localparam int MeterR = 2;

  meter_t meters[3];
  int r_gaps = 0;
  longint r_last_cycle = -1;

  function automatic void meter_tick(int index);
    if (meters[index].count == 0) meters[index].first = cycle;
    meters[index].last = cycle;
    meters[index].count++;
  endfunction

  function automatic void meter_clear(int index);
    meters[index] = '{count: 0, first: 0, last: 0};
  endfunction

  // Check that a stream moved the expected transfers at one per cycle, apart from the idle
  // cycles allowed
  function automatic void check_rate(string name, meter_t m, int expected, int idle);
    longint span = m.last - m.first + 1;
    $display("FIGURE ni_init_throughput %s: %0d in %0d cycles", name, m.count, span);
    if (m.count != expected) begin
      fail($sformatf("%s: %0d transfers, expected %0d", name, m.count, expected));
    end else if (span > m.count + idle) begin
      fail($sformatf("%s: %0d transfers took %0d cycles", name, m.count, span));
    end
  endfunction
  int stall_by_class[2] = '{0, 0};
  int heads_by_class[2] = '{0, 0};
  longint bytes_by_class[2] = '{0, 0};
  bit urgency_exact = 1;

  always @(posedge clk or negedge rst_noc_n) begin
    if (!rst_noc_n) net_time <= 0;
    else net_time <= net_time + 1;
  end

  function automatic ini_cfg_t cfg_at(longint t);
    for (int i = cfg_log.size() - 1; i >= 0; i--) begin
      if (cfg_log_time[i] <= t) return cfg_log[i];
    end
    return cfg_log[0];
  endfunction

  function automatic longint last_cfg_change(longint t);
    for (int i = cfg_log.size() - 1; i >= 0; i--) begin
      if (cfg_log_time[i] <= t) return cfg_log_time[i];
    end
    return 0;
  endfunction

  // Settings take effect in the cycle they are written
  task automatic set_bucket(int c, bit enable, reg_mode_e mode, int rate, int depth,
                            int escalate = 0);
    @(negedge clk);
    cfg.bucket[c].enable = enable;
    cfg.bucket[c].mode = mode;
    cfg.bucket[c].rate = RATE_W'(rate);
    cfg.bucket[c].depth = DEPTH_W'(depth);
    cfg.bucket[c].escalate = ESCALATE_W'(escalate);
    cfg_log_time.push_back(net_time);
    cfg_log.push_back(cfg);
    $display(
        "ni_init: cycle %0d class %0d bucket enable %0d mode %0d rate %0d depth %0d escalate %0d",
        net_time, c, enable, mode, rate, depth, escalate);
  endtask

  // Balance at the start of the model's cycle: a network reset or a disabled bucket fills it
  function automatic longint model_start_balance(int c);
    ini_cfg_t k = cfg_at(model_time[c]);
    if (!model_enabled[c]) return longint'(k.bucket[c].depth) * 16;
    return model_balance[c];
  endfunction

  // One network cycle of a bucket: refill and spend, then clip to DEPTH
  function automatic void model_step(int c, longint spend_bytes);
    ini_cfg_t k = cfg_at(model_time[c]);
    longint   depth = longint'(k.bucket[c].depth) * 16;
    model_balance[c] = model_start_balance(c);
    model_enabled[c] = k.bucket[c].enable;
    if (k.bucket[c].enable) begin
      longint v = model_balance[c] + longint'(k.bucket[c].rate) - spend_bytes * 16;
      if (v > depth) v = depth;
      if (v < -MaxDebt) v = -MaxDebt;
      model_balance[c] = v;
    end
    model_time[c]++;
  endfunction

  function automatic int base_urgency(bucket_cfg_t b, longint balance);
    if (!b.enable) return 0;
    if (b.mode == REG_MODE_SOFT && balance < 0) return 0;
    return (balance >= longint'(b.depth) * 8) ? 2 : 1;
  endfunction

  // Check a head against the bucket in the cycle it was injected, then spend its bytes
  function automatic void model_head(int c, head_t h);
    longint t = net_time - longint'(16'(net_time[15:0] - h.inject_time));
    ini_cfg_t k;
    ini_cfg_t k_before;
    bucket_cfg_t b;
    longint bytes = longint'(h.len + 1) << h.size;
    int expected;
    if (t < model_time[c]) begin
      fail($sformatf("class %0d head injected at %0d, before the last one", c, t));
      return;
    end
    while (model_time[c] < t) model_step(c, 0);
    k = cfg_at(t);
    b = k.bucket[c];
    model_balance[c] = model_start_balance(c);
    // The pass of a cycle follows the settings of the cycle before
    k_before = cfg_at(t - 1);
    if (b.enable && b.mode == REG_MODE_LIMIT && k_before.bucket[c].enable &&
        k_before.bucket[c].mode == REG_MODE_LIMIT && model_balance[c] < 0)
      fail($sformatf(
           "class %0d injected at %0d with balance %0d/16 in limit mode", c, t, model_balance[c]));
    expected = base_urgency(b, model_balance[c]);
    if (t >= last_cfg_change(t) + 2) begin
      if (b.escalate == 0 || urgency_exact || expected == 0) begin
        if (int'(h.urgency) != expected)
          fail($sformatf(
               "class %0d urgency %0d at %0d, expected %0d (balance %0d/16)",
               c,
               h.urgency,
               t,
               expected,
               model_balance[c]
               ));
      end else if (int'(h.urgency) != expected && int'(h.urgency) != expected + 1) begin
        fail($sformatf(
             "class %0d urgency %0d at %0d, expected %0d or escalated", c, h.urgency, t, expected));
      end
    end
    urgency_seen[c][h.urgency]++;
    heads_by_class[c]++;
    bytes_by_class[c] += bytes;
    inject_time_log[c].push_back(t);
    inject_bytes_log[c].push_back(bytes);
    model_step(c, bytes);
  endfunction

  // Limit-mode budget over every window between two injections of a class
  function automatic void check_windows(int c, int rate, int depth);
    int n = inject_time_log[c].size();
    for (int i = 0; i < n; i++) begin
      longint sum = 0;
      for (int j = i; j < n; j++) begin
        longint span = inject_time_log[c][j] - inject_time_log[c][i] + 1;
        sum += inject_bytes_log[c][j];
        if (sum * 16 > longint'(depth) * 16 + longint'(rate) * span + 128 * 16) begin
          fail(
              $sformatf(
              "class %0d sent %0d bytes in %0d cycles from %0d", c, sum, span, inject_time_log[c][i]
              ));
          return;
        end
      end
    end
  endfunction

  function automatic ini_ax_t simple_ax(int id, longint addr, int beats, int qos);
    ini_ax_t ax = '0;
    ax.id = 8'(id);
    ax.addr = 40'(addr);
    ax.len = 8'(beats - 1);
    ax.size = 3'd5;
    ax.burst = BURST_INCR;
    ax.qos = 4'(qos);
    return ax;
  endfunction

  task automatic wait_class_done(int c, int count, int limit);
    longint start = cycle;
    while (done_by_class[c] < count && cycle - start < limit) @(negedge clk);
  endtask

  // Cases
  task automatic case_random();
    for (int n = 0; n < 1500; n++) begin
      if ($urandom_range(1)) ar_queue.push_back(random_ax(0, 6, 3));
      else issue_write(random_ax(1, 6, 3));
    end
    wait_idle(Timeout);
    check_memory();
    check_stats();
  endtask

  task automatic case_same_id_reverse();
    ini_ax_t a = '0;
    ini_ax_t b;
    a.id = 8'd5;
    a.len = 8'd7;
    a.size = 3'd5;
    a.burst = BURST_INCR;
    a.addr = 40'h00_0000_1000;
    b = a;
    b.addr = 40'h40_0000_2040;
    hold_rsp = 1;
    newest_first = 1;
    ar_queue.push_back(a);
    ar_queue.push_back(b);
    while (rd_packets < 5) @(negedge clk);
    repeat (10) @(negedge clk);
    hold_rsp = 0;
    wait_idle(20000);
    check_stats();
  endtask

  task automatic case_tables_full();
    int ar_stall = 0;
    int aw_stall = 0;
    hold_rsp = 1;
    ar_pct = 100;
    aw_pct = 100;
    w_pct = 100;
    for (int n = 0; n < 64; n++) begin
      ini_ax_t ax = '0;
      ax.id = 8'(n % 3);
      ax.size = 3'd5;
      ax.len = 8'd7;
      ax.burst = BURST_INCR;
      ax.addr = 40'h00_0000_0000 + 40'(n * 256);
      ar_queue.push_back(ax);
    end
    for (int n = 0; n < 32; n++) begin
      ini_ax_t ax = '0;
      ax.id = 8'(n % 2);
      ax.size = 3'd5;
      ax.len = 8'd3;
      ax.burst = BURST_INCR;
      ax.addr = 40'h00_0001_0040 + 40'(n * 256);
      issue_write(ax);
    end
    while ((reads_accepted < 64 || writes_accepted < 32) && cycle < 5000) begin
      @(negedge clk);
      #2;
      if (axi_req.ar_valid && !axi_rsp.ar_ready) ar_stall++;
      if (axi_req.aw_valid && !axi_rsp.aw_ready) aw_stall++;
    end
    if (reads_accepted != 64 || writes_accepted != 32)
      fail($sformatf("accepted %0d reads and %0d writes", reads_accepted, writes_accepted));
    if (ar_stall > 0 || aw_stall > 0)
      fail($sformatf(
           "ARREADY low %0d and AWREADY low %0d cycles before the tables filled", ar_stall, aw_stall
           ));
    repeat (600) @(negedge clk);
    if (wr_packets != 64) fail($sformatf("%0d write chunks injected, expected 64", wr_packets));
    if (rd_packets != 64) fail($sformatf("%0d read chunks injected, expected 64", rd_packets));
    for (int n = 0; n < 4; n++) begin
      ini_ax_t ax = '0;
      ax.id   = 8'd9;
      ax.addr = 40'h00_0000_8000;
      ar_queue.push_back(ax);
    end
    repeat (50) @(negedge clk);
    if (reads_accepted > 66)
      fail($sformatf("%0d reads accepted, table and queue hold 66", reads_accepted));
    if ($countones(dut.rd_table_i.valid_q) != 64) fail("read table not full");
    hold_rsp = 0;
    wait_idle(50000);
    check_memory();
    check_stats();
  endtask

  // Request flits, response flits and R beats at one per cycle through the RAM paths. Each
  // stream is held until the stages and RAMs ahead of it are full, then released.
  task automatic case_throughput();
    ar_pct = 100;
    aw_pct = 100;
    w_pct = 100;
    r_pct = 0;
    b_pct = 100;
    req_pct = 100;
    rsp_pct = 100;
    rsp_delay = 0;
    hold_rsp = 1;

    $display("ni_init: 64 reads of 128 bytes, both classes, held at the node");
    hold_req = 2'b11;
    for (int n = 0; n < 64; n++) begin
      ar_queue.push_back(simple_ax(n % 8, 64'h00_0000_0000 + n * 128, 4, (n % 2) ? 0 : 15));
    end
    while (reads_accepted < 64 && cycle < 5000) @(negedge clk);
    repeat (20) @(negedge clk);
    meter_clear(MeterRequest);
    hold_req = 2'b00;
    while (rd_packets < 64 && cycle < 10000) @(negedge clk);
    check_rate("read requests", meters[MeterRequest], 64, 0);

    $display("ni_init: 320 response flits, then 256 R beats with one load cycle per read");
    meter_clear(MeterResponse);
    hold_rsp = 0;
    while (meters[MeterResponse].count < 320 && cycle < 15000) @(negedge clk);
    repeat (20) @(negedge clk);
    check_rate("response flits", meters[MeterResponse], 320, 0);
    meter_clear(MeterR);
    r_pct = 100;
    while (reads_done < 64 && cycle < 20000) @(negedge clk);
    check_rate("R beats", meters[MeterR], 256, 63);

    $display("ni_init: 16 reads of 512 bytes, R released once their data is in");
    r_pct = 0;
    meter_clear(MeterResponse);
    for (int n = 0; n < 16; n++) begin
      ar_queue.push_back(simple_ax(n % 4, 64'h00_0004_0000 + n * 512, 16, 15));
    end
    while (meters[MeterResponse].count < 320 && cycle < 30000) @(negedge clk);
    repeat (20) @(negedge clk);
    meter_clear(MeterR);
    r_gaps = 0;
    r_pct  = 100;
    while (reads_done < 80 && cycle < 40000) @(negedge clk);
    check_rate("R beats of long reads", meters[MeterR], 256, 15);
    if (r_gaps != 0) fail($sformatf("%0d gaps between beats of one read", r_gaps));

    $display("ni_init: 32 reads of one chunk in one class, one every second cycle");
    hold_req[0] = 1'b1;
    for (int n = 0; n < 32; n++) begin
      ar_queue.push_back(simple_ax(n % 8, 64'h00_0002_0000 + n * 32, 1, 15));
    end
    while (reads_accepted < 112 && cycle < 45000) @(negedge clk);
    repeat (20) @(negedge clk);
    meter_clear(MeterRequest);
    hold_req[0] = 1'b0;
    while (rd_packets < 160 && cycle < 46000) @(negedge clk);
    check_rate("read requests of one class", meters[MeterRequest], 32, 32);

    $display("ni_init: 16 writes of 128 bytes held at the node");
    hold_req[0] = 1'b1;
    for (int n = 0; n < 16; n++) begin
      issue_write(simple_ax(n % 8, 64'h00_0001_0000 + n * 128, 4, 15));
    end
    repeat (100) @(negedge clk);
    meter_clear(MeterRequest);
    hold_req[0] = 1'b0;
    while (wr_packets < 16 && cycle < 50000) @(negedge clk);
    check_rate("write flits", meters[MeterRequest], 80, 0);

    wait_idle(50000);
    check_memory();
    check_stats();
  endtask

  // A write past the 32 live entries must wait in the AW queue until one frees
  task automatic case_write_table_full();
    int extra_id[2] = '{0, 7};
    hold_rsp = 1;
    aw_pct = 100;
    w_pct = 100;
    for (int round = 0; round < 2; round++) begin
      int base_writes = writes_accepted;
      int base_packets = wr_packets;
      ini_ax_t ax = '0;
      $display("ni_init: round %0d, 33rd write with ID %0d", round, extra_id[round]);
      ax.size  = 3'd5;
      ax.len   = 8'd7;
      ax.burst = BURST_INCR;
      for (int n = 0; n < 33; n++) begin
        ax.id   = (n < 32) ? 8'(n % 3) : 8'(extra_id[round]);
        ax.addr = 40'h00_0002_0000 + 40'(round * 40'h1_0000) + 40'(n * 256);
        issue_write(ax);
      end

      // Fill the table, then give the 33rd write time to be wrongly taken
      while (writes_accepted - base_writes < 33 && cycle < 20000 * (round + 1)) @(negedge clk);
      if (writes_accepted - base_writes != 33)
        fail($sformatf("%0d writes accepted at AW, expected 33", writes_accepted - base_writes));
      repeat (600) @(negedge clk);
      if (wr_packets - base_packets != 64)
        fail($sformatf(
             "%0d write chunks injected with the table full, expected 64", wr_packets - base_packets
             ));
      if (writes_done != 33 * round) fail($sformatf("%0d B before any response", writes_done));

      // Release the responses and expect every B in order
      hold_rsp = 0;
      wait_idle(20000);
      if (wr_packets - base_packets != 66)
        fail($sformatf("%0d write chunks injected, expected 66", wr_packets - base_packets));
      if (writes_done != 33 * (round + 1))
        fail($sformatf("%0d writes completed, expected %0d", writes_done, 33 * (round + 1)));
      hold_rsp = 1;
    end
    hold_rsp = 0;
    check_memory();
    check_stats();
  endtask

  task automatic case_bursts();
    ini_ax_t list[$];
    ini_ax_t ax;
    // Narrow INCR, unaligned, across windows
    ax = '0;
    ax.addr = 40'h00_0000_0173;
    ax.size = 3'd2;
    ax.len = 8'd40;
    ax.burst = BURST_INCR;
    list.push_back(ax);
    ax.addr = 40'h40_0000_0ff1;
    ax.size = 3'd5;
    ax.len  = 8'd0;
    list.push_back(ax);
    ax.addr = 40'h40_0000_0e01;
    ax.size = 3'd0;
    ax.len  = 8'd255;
    list.push_back(ax);
    ax.addr = 40'h40_0000_000b;
    ax.size = 3'd5;
    ax.len  = 8'd127;
    list.push_back(ax);
    // WRAP short and long
    ax.burst = BURST_WRAP;
    ax.addr  = 40'h50_0000_0068;
    ax.size  = 3'd3;
    ax.len   = 8'd7;
    list.push_back(ax);
    ax.addr = 40'h50_0000_01a0;
    ax.size = 3'd5;
    ax.len  = 8'd15;
    list.push_back(ax);
    ax.addr = 40'h50_0000_0130;
    ax.size = 3'd4;
    ax.len  = 8'd15;
    list.push_back(ax);
    ax.addr = 40'h50_0000_0006;
    ax.size = 3'd1;
    ax.len  = 8'd1;
    list.push_back(ax);
    // FIXED
    ax.burst = BURST_FIXED;
    ax.addr  = 40'h80_0000_0044;
    ax.size  = 3'd2;
    ax.len   = 8'd9;
    list.push_back(ax);
    ax.addr = 40'h80_0000_0060;
    ax.size = 3'd5;
    ax.len  = 8'd3;
    list.push_back(ax);
    // Exclusive
    ax.burst = BURST_INCR;
    ax.lock  = 1'b1;
    ax.addr  = 40'h00_0000_0080;
    ax.size  = 3'd3;
    ax.len   = 8'd15;
    list.push_back(ax);
    ax.burst = BURST_WRAP;
    ax.addr  = 40'h00_0000_0238;
    ax.size  = 3'd3;
    ax.len   = 8'd3;
    list.push_back(ax);
    foreach (list[i]) begin
      ini_ax_t w = list[i];
      ar_queue.push_back(list[i]);
      w.addr[16] = 1'b1;
      w.id = 8'(i);
      issue_write(w);
    end
    wait_idle(50000);
    check_memory();
    check_stats();
  endtask

  task automatic case_decode_err();
    int expected_rd = 0;
    int expected_wr = 0;
    for (int n = 0; n < 40; n++) begin
      ini_ax_t ax = random_ax(0, 1, 30);
      ini_ax_t w = random_ax(1, 1, 30);
      if (ref_node(ax.addr) < 0) expected_rd++;
      if (ref_node(w.addr) < 0) expected_wr++;
      ar_queue.push_back(ax);
      issue_write(w);
    end
    wait_idle(100000);
    if (err_by_kind[ERR_DECODE_READ] != expected_rd || err_by_kind[ERR_DECODE_WRITE] != expected_wr)
      fail($sformatf(
           "decode errors logged %0d/%0d expected %0d/%0d",
           err_by_kind[ERR_DECODE_READ],
           err_by_kind[ERR_DECODE_WRITE],
           expected_rd,
           expected_wr
           ));
    check_memory();
    check_stats();
  endtask

  // Write of four chunks; the region is revoked after the first chunk, with W stalled
  task automatic case_fw_write();
    ini_ax_t ax = '0;
    w256_t   first_beats [4];
    longint  start_cycle;
    ax.id = 8'd3;
    ax.addr = 40'h00_0001_4000;
    ax.size = 3'd5;
    ax.len = 8'd15;
    ax.burst = BURST_INCR;
    w_pct = 100;
    denied_next_write = 1;
    issue_write(ax);
    for (int j = 0; j < 4; j++) first_beats[j] = w_queue[j];
    // Let the first chunk through, then hold W
    w_budget = 4;
    while (w_queue.size() > 12) @(negedge clk);
    while (wr_packets < 1) @(negedge clk);
    hold_rsp = 1;
    fw.region[0].enable = 1'b0;
    pulse_fw();
    repeat (3) @(negedge clk);
    if (!drain_busy) fail("drain status low with a chunk in flight after the region write");
    w_budget = -1;
    repeat (200) @(negedge clk);
    if (!drain_busy) fail("drain status cleared before the chunk completed");
    hold_rsp = 0;
    start_cycle = cycle;
    while (drain_busy && cycle - start_cycle < 1000) @(negedge clk);
    if (drain_busy) fail("drain status stuck");
    wait_idle(20000);
    if (wr_packets != 1) fail($sformatf("%0d write chunks injected, expected 1", wr_packets));
    if (err_by_kind[ERR_FIREWALL_WRITE] != 1) fail("write firewall error not logged once");
    // The first chunk was written, the rest not
    for (int a = 0; a < 512; a++) begin
      longint addr = 64'h1_4000 + a;
      if (a < 128) begin
        if (first_beats[a/32].strb[a%32] && target_byte(
                addr
            ) != first_beats[a/32].data[(a%32)*8+:8])
          fail($sformatf("first chunk byte %0d not written", a));
      end else if (target_mem.exists(addr)) begin
        fail($sformatf("byte %0d of a refused chunk written", a));
      end
    end
    check_memory();
    check_stats();
  endtask

  // Two reads held at injection across a region change
  task automatic case_fw_read_held();
    ini_ax_t ax = '0;
    ax.id = 8'd4;
    ax.addr = 40'h00_0000_5000;
    ax.size = 3'd5;
    ax.len = 8'd3;
    ax.burst = BURST_INCR;
    hold_req = 2'b11;
    ar_queue.push_back(ax);
    ar_queue.push_back(ax);
    while (reads_accepted < 2) @(negedge clk);
    // The second read is still queued, so the change refuses it
    foreach (read_exp[4][1].resp[j]) begin
      read_exp[4][1].resp[j] = RESP_SLVERR;
      read_exp[4][1].data[j] = '0;
    end
    repeat (10) @(negedge clk);
    fw.region[0].enable = 1'b0;
    pulse_fw();
    // The packet already offered was checked before the change and is tracked by the drain bit
    repeat (3) @(negedge clk);
    if (!drain_busy) fail("drain status low with a packet offered before the region write");
    hold_req = 2'b00;
    wait_idle(20000);
    if (drain_busy) fail("drain status stuck");
    if (rd_packets != 1) fail($sformatf("%0d read chunks injected, expected 1", rd_packets));
    if (err_by_kind[ERR_FIREWALL_READ] != 1) fail("read firewall error not logged once");
    check_stats();
  endtask

  // Tile reset in mid-traffic
  task automatic case_tile_reset();
    ini_ax_t lat = '0;
    ini_ax_t bulk;
    ini_ax_t wr;
    int seen;
    for (int n = 0; n < 60; n++) begin
      if ($urandom_range(1)) ar_queue.push_back(random_ax(0, 4, 0));
      else issue_write(random_ax(1, 4, 0));
    end
    repeat (300) @(negedge clk);
    // A read that waits before its table entry, and a write without W data
    hold_rsp = 1;
    lat.id = 8'd77;
    lat.qos = 4'd15;
    lat.addr = 40'h00_0000_2000;
    lat.size = 3'd5;
    lat.burst = BURST_INCR;
    bulk = lat;
    bulk.qos = 4'd0;
    ar_queue.push_back(lat);
    ar_queue.push_back(bulk);
    wr = lat;
    wr.addr = 40'h00_0001_2000;
    hold_w = 1;
    aw_queue.push_back(wr);
    repeat (60) @(negedge clk);
    // Reset the tile; the testbench forgets every transaction in flight
    tile_rst_sync_n = 1'b0;
    forget_traffic();
    hold_w = 0;
    repeat (5) @(negedge clk);
    hold_rsp = 0;
    repeat (100) @(negedge clk);
    // Access in the first cycle after the release, with the IDs used before
    ar_pct = 100;
    aw_pct = 100;
    w_pct  = 100;
    ar_queue.push_back(bulk);
    issue_write(wr);
    @(posedge clk);
    tile_rst_sync_n <= 1'b1;
    seen = 0;
    @(negedge clk);
    #2;
    if (axi_rsp.ar_ready && axi_req.ar_valid) seen++;
    if (seen == 0) fail("AR not accepted in the first cycle after reset");
    if (!(axi_rsp.aw_ready && axi_req.aw_valid))
      fail("AW not accepted in the first cycle after reset");
    wait_idle(50000);
    if (axi_active_in_reset != 0)
      fail($sformatf("AXI ready or valid high in %0d reset cycles", axi_active_in_reset));
    check_memory();
    if (dut.slots_i.free_q != '1) fail("slots not all free after the orphans returned");
    if (dut.rd_table_i.valid_q != '0) fail("read entries live after the test");
    if (dut.wr_table_i.valid_q != '0) fail("write entries live after the test");
  endtask

  // Responses of reads orphaned by a tile reset are discarded, and the port again keeps 64 reads
  // outstanding once they have arrived
  task automatic case_tile_reset_orphan();
    int packets;
    int accepted;
    int ar_stall = 0;
    longint start;
    hold_rsp = 1;
    ar_pct = 100;
    r_pct = 100;

    // Send reads of both classes and hold their responses at the node
    for (int n = 0; n < 16; n++)
      ar_queue.push_back(simple_ax(n % 4, 'h1_0000 + n * 128, 4, (n % 2 == 0) ? 12 : 0));
    start = cycle;
    while (rd_packets < 16 && cycle - start < 3000) @(negedge clk);
    if (rd_packets != 16)
      fail($sformatf("%0d read chunks before the reset, expected 16", rd_packets));

    // Reset the tile with every response still held, then release it
    tile_rst_sync_n = 1'b0;
    forget_traffic();
    repeat (100) @(negedge clk);
    @(posedge clk);
    tile_rst_sync_n <= 1'b1;
    repeat (20) @(negedge clk);

    // Deliver the orphaned responses; an R beat for any of them fails in sample
    hold_rsp = 0;
    start = cycle;
    while ((pending.size() != 0 || sending[0] != null || sending[1] != null) &&
           cycle - start < 3000)
      @(negedge clk);
    if (pending.size() != 0) fail("orphaned responses not taken by the interface");
    repeat (50) @(negedge clk);
    if (reads_done != 0)
      fail($sformatf("%0d reads completed at the port after the reset", reads_done));

    // Fill the read table again with responses held
    hold_rsp = 1;
    packets  = rd_packets;
    accepted = reads_accepted;
    for (int n = 0; n < 64; n++)
      ar_queue.push_back(simple_ax(n % 8, 'h4_0000 + n * 128, 4, (n % 2 == 0) ? 12 : 0));
    start = cycle;
    while ((reads_accepted - accepted < 64 || rd_packets - packets < 64) && cycle - start < 3000)
    begin
      @(negedge clk);
      #2;
      if (axi_req.ar_valid && !axi_rsp.ar_ready && reads_accepted - accepted < 64) ar_stall++;
    end
    if (reads_accepted - accepted != 64)
      fail($sformatf("accepted %0d reads after the reset, expected 64", reads_accepted - accepted));
    if (rd_packets - packets != 64)
      fail($sformatf("%0d of 64 reads outstanding at the node after the reset", rd_packets - packets
           ));
    if (ar_stall > 0) fail($sformatf("ARREADY low %0d cycles before the table filled", ar_stall));
    hold_rsp = 0;
    wait_idle(50000);
    if (reads_done != 64) fail($sformatf("%0d of 64 reads completed", reads_done));
    check_memory();
  endtask

  // Limit mode: a held bulk class lets latency reads and every response through
  task automatic case_reg_limit();
    int bulk_reads = 60;
    int lat_reads = 40;
    longint start;
    longint elapsed;
    longint budget;
    req_pct   = 100;
    rsp_delay = 20;
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 64, 1024);
    for (int n = 0; n < bulk_reads; n++)
      ar_queue.push_back(simple_ax(n % 4, 'h1_0000 + n * 512, 16, 2));
    for (int n = 0; n < 8; n++) issue_write(simple_ax(8 + n % 2, 'h2_0000 + n * 256, 8, 1));
    repeat (1500) @(negedge clk);
    start = cycle;
    for (int n = 0; n < lat_reads; n++)
      ar_queue.push_back(simple_ax(20 + n % 3, 'h40_0000_4000 + n * 128, 4, 12));
    wait_class_done(0, lat_reads, 3000);
    $display("ni_init: %0d latency reads done in %0d cycles, %0d bulk reads and writes done",
             done_by_class[0], cycle - start, done_by_class[1]);
    if (done_by_class[0] != lat_reads) fail("latency reads held behind the regulated bulk class");
    if (done_by_class[1] >= bulk_reads / 2)
      fail("bulk class was not held, so the case proves nothing");
    wait_idle(Timeout);
    elapsed = inject_time_log[1][$] - inject_time_log[1][0];
    budget  = 1024 + 64 * elapsed / 16 + 128;
    $display("FIGURE ni_init_reg_limit bulk bytes %0d in %0d cycles, budget %0d",
             bytes_by_class[1], elapsed, budget);
    if (bytes_by_class[1] * 10 < budget * 8) fail("bulk class sent far below its rate");
    check_windows(1, 64, 1024);
    if (urgency_seen[1][1] == 0 || urgency_seen[1][2] == 0) fail("urgency 1 and 2 not both seen");
    check_memory();
    check_stats();
  endtask

  // Soft mode never holds and marks packets sent below zero with urgency 0
  task automatic case_reg_soft();
    longint start;
    req_pct   = 100;
    rsp_delay = 10;
    set_bucket(1, 1'b1, REG_MODE_SOFT, 16, 512);
    set_bucket(0, 1'b1, REG_MODE_SOFT, 64, 256);
    start = cycle;
    for (int n = 0; n < 60; n++) ar_queue.push_back(simple_ax(n % 4, 'h1_0000 + n * 256, 8, 3));
    for (int n = 0; n < 20; n++) ar_queue.push_back(simple_ax(5, 'h40_0000_8000 + n * 128, 4, 9));
    wait_idle(20000);
    $display("FIGURE ni_init_reg_soft 80 reads in %0d cycles, bulk urgency 0/1/2: %0d/%0d/%0d",
             cycle - start, urgency_seen[1][0], urgency_seen[1][1], urgency_seen[1][2]);
    if (cycle - start > 4000) fail("soft mode held packets");
    if (urgency_seen[1][0] == 0 || urgency_seen[1][2] == 0)
      fail("soft urgencies 0 and 2 not both seen");
    if (urgency_seen[1][3] != 0) fail("urgency 3 without escalation");
    check_stats();
  endtask

  // RATE 0: the class sends until its balance is below zero and waits for a settings change
  task automatic case_reg_rate_zero();
    int stalls;
    int release_mode;
    req_pct   = 100;
    rsp_delay = 10;
    for (release_mode = 0; release_mode < 3; release_mode++) begin
      int heads = heads_by_class[1];
      int lat_done = done_by_class[0];
      set_bucket(1, 1'b0, REG_MODE_LIMIT, 0, 300);
      set_bucket(1, 1'b1, REG_MODE_LIMIT, 0, 300);
      // A four-chunk read first, so that R would stop inside it if it started too early
      ar_queue.push_back(simple_ax(0, 'h3_0000, 16, 0));
      for (int n = 0; n < 11; n++) ar_queue.push_back(simple_ax(n % 2, 'h3_1000 + n * 128, 4, 0));
      repeat (400) @(negedge clk);
      // 300 bytes allow three chunks of 128, which leaves -84
      if (heads_by_class[1] - heads != 3)
        fail(
            $sformatf(
            "%0d bulk packets sent with RATE 0 and DEPTH 300, expected 3", heads_by_class[1] - heads
            ));
      stalls = stall_by_class[1];
      for (int n = 0; n < 10; n++)
      ar_queue.push_back(simple_ax(6, 'h40_0000_c000 + n * 128, 4, 15));
      repeat (200) @(negedge clk);
      stalls = stall_by_class[1] - stalls;
      if (stalls != 200) fail($sformatf("bulk stall counted %0d of 200 held cycles", stalls));
      if (done_by_class[0] - lat_done != 10) fail("latency reads held behind a RATE 0 bulk class");
      case (release_mode)
        0: set_bucket(1, 1'b1, REG_MODE_LIMIT, 256, 300);
        1: set_bucket(1, 1'b1, REG_MODE_SOFT, 0, 300);
        default: set_bucket(1, 1'b0, REG_MODE_LIMIT, 0, 300);
      endcase
      wait_idle(20000);
      if (heads_by_class[1] - heads != 15) fail("bulk reads not released by the settings change");
    end
    check_stats();
  endtask

  // Packets larger than DEPTH wait only for a balance of zero
  task automatic case_reg_large();
    int depths[2] = '{0, 64};
    req_pct   = 100;
    rsp_delay = 10;
    foreach (depths[i]) begin
      longint start_bytes = bytes_by_class[1];
      int first = inject_time_log[1].size();
      longint elapsed;
      longint expect_bytes;
      set_bucket(1, 1'b1, REG_MODE_LIMIT, 64, depths[i]);
      for (int n = 0; n < 40; n++) ar_queue.push_back(simple_ax(n % 3, 'h5_0000 + n * 128, 4, 1));
      for (int n = 0; n < 4; n++) issue_write(simple_ax(3, 'h6_0000 + n * 128, 4, 1));
      wait_idle(20000);
      elapsed = inject_time_log[1][$] - inject_time_log[1][first];
      expect_bytes = 64 * elapsed / 16;
      $display("FIGURE ni_init_reg_large depth %0d: %0d bytes in %0d cycles at 4 bytes per cycle",
               depths[i], bytes_by_class[1] - start_bytes, elapsed);
      if ((bytes_by_class[1] - start_bytes) * 10 < expect_bytes * 9)
        fail("DEPTH below the packet size lost rate");
      if ((bytes_by_class[1] - start_bytes) > expect_bytes + depths[i] + 128 + 128)
        fail("DEPTH below the packet size exceeded the rate");
    end
    check_memory();
    check_stats();
  endtask

  // Settings written in mid-traffic on both classes
  task automatic case_reg_settings();
    urgency_exact = 0;
    set_bucket(0, 1'b1, REG_MODE_LIMIT, 256, 2048, 40);
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 128, 4096, 0);
    for (int n = 0; n < 600; n++) begin
      if ($urandom_range(1)) ar_queue.push_back(random_ax(0, 6, 3));
      else issue_write(random_ax(1, 6, 3));
    end
    for (int step = 0; step < 24; step++) begin
      int c = step % 2;
      repeat ($urandom_range(100, 400)) @(negedge clk);
      case ($urandom_range(
          5
      ))
        0: set_bucket(c, 1'b1, REG_MODE_LIMIT, $urandom_range(16, 512), $urandom_range(0, 256));
        1:
        set_bucket(c, 1'b1, REG_MODE_LIMIT, $urandom_range(64, 512), $urandom_range(512, 8192),
                   $urandom_range(0, 60));
        2: set_bucket(c, 1'b1, REG_MODE_SOFT, $urandom_range(0, 64), $urandom_range(0, 1024));
        3: set_bucket(c, 1'b0, REG_MODE_LIMIT, 0, $urandom_range(0, 1024));
        4:
        set_bucket(c, cfg.bucket[c].enable, cfg.bucket[c].mode, cfg.bucket[c].rate,
                   cfg.bucket[c].depth / 4, cfg.bucket[c].escalate);
        default: set_bucket(c, 1'b1, cfg.bucket[c].mode, 0, cfg.bucket[c].depth);
      endcase
    end
    set_bucket(0, 1'b1, REG_MODE_LIMIT, 512, 1024);
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 512, 1024);
    wait_idle(Timeout);
    $display("ni_init: %0d latency and %0d bulk packets", heads_by_class[0], heads_by_class[1]);
    check_memory();
    check_stats();
  endtask

  // Tile reset with packets held by the regulator: they are dropped and spend nothing
  task automatic case_reg_tile_reset();
    int heads;
    int latency_done;
    ini_ax_t rd;
    ini_ax_t wr;
    req_pct   = 100;
    rsp_delay = 10;
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 0, 200);
    for (int n = 0; n < 10; n++) ar_queue.push_back(simple_ax(n % 2, 'h7_0000 + n * 128, 4, 0));
    issue_write(simple_ax(4, 'h8_0000, 4, 0));
    repeat (300) @(negedge clk);
    heads = heads_by_class[1];
    if (heads != 2) fail($sformatf("%0d bulk packets before the reset, expected 2", heads));
    for (int n = 0; n < 6; n++) ar_queue.push_back(simple_ax(9, 'h40_0000_2000 + n * 128, 4, 14));
    repeat (200) @(negedge clk);
    if (done_by_class[0] != 6) fail("latency reads held behind the held bulk class");
    tile_rst_sync_n = 1'b0;
    forget_traffic();
    repeat (100) @(negedge clk);
    // Access in the first cycle after the release, with the bulk class still at RATE 0
    ar_pct = 100;
    aw_pct = 100;
    w_pct = 100;
    latency_done = done_by_class[0];
    rd = simple_ax(9, 'h40_0000_3000, 4, 14);
    wr = simple_ax(4, 'h8_0000, 4, 0);
    ar_queue.push_back(rd);
    issue_write(wr);
    @(posedge clk);
    tile_rst_sync_n <= 1'b1;
    @(negedge clk);
    #2;
    if (!(axi_rsp.ar_ready && axi_req.ar_valid))
      fail("AR not accepted in the first cycle after reset");
    if (!(axi_rsp.aw_ready && axi_req.aw_valid))
      fail("AW not accepted in the first cycle after reset");

    // Reuse the entries the dropped bulk backlog held
    $display("reg_tile_reset: latency reads on the freed entries");
    for (int n = 1; n < 8; n++) ar_queue.push_back(simple_ax(9, 'h40_0000_3000 + n * 128, 4, 14));
    wait_class_done(0, latency_done + 8, 5000);
    if (done_by_class[0] != latency_done + 8)
      fail($sformatf("%0d of 8 latency reads done", done_by_class[0] - latency_done));
    if (heads_by_class[1] != heads) fail("bulk packets left at RATE 0 after the reset");

    // Release the bulk class with new reads on entries the old backlog named
    $display("reg_tile_reset: bulk class released");
    for (int n = 0; n < 3; n++) ar_queue.push_back(simple_ax(n % 2, 'h7_1000 + n * 128, 4, 0));
    repeat (50) @(negedge clk);
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 8, 200);
    wait_idle(20000);
    if (heads_by_class[1] != heads + 4)
      fail($sformatf("%0d bulk packets after the reset, expected 4", heads_by_class[1] - heads));
    if (axi_active_in_reset != 0)
      fail($sformatf("AXI ready or valid high in %0d reset cycles", axi_active_in_reset));
    check_memory();
    if (dut.slots_i.free_q != '1) fail("slots not all free after the test");
  endtask

  // Escalation counts waits with a pass only
  task automatic case_reg_escalate();
    int heads;
    req_pct   = 100;
    rsp_delay = 10;
    // Held by its own bucket only: never escalates
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 16, 256, 20);
    for (int n = 0; n < 16; n++) ar_queue.push_back(simple_ax(n % 2, 'h9_0000 + n * 128, 4, 0));
    wait_idle(20000);
    if (urgency_seen[1][3] != 0) fail("urgency 3 from a wait on the own bucket");
    // Held by the network with a pass: escalates
    urgency_exact = 0;
    set_bucket(1, 1'b1, REG_MODE_LIMIT, 256, 4096, 20);
    repeat (300) @(negedge clk);
    hold_req[1] = 1'b1;
    for (int n = 0; n < 4; n++) ar_queue.push_back(simple_ax(2, 'ha_0000 + n * 128, 4, 0));
    repeat (100) @(negedge clk);
    hold_req[1] = 1'b0;
    wait_idle(20000);
    $display("ni_init: bulk urgency 1/2/3: %0d/%0d/%0d", urgency_seen[1][1], urgency_seen[1][2],
             urgency_seen[1][3]);
    if (urgency_seen[1][3] == 0) fail("no escalation after a wait of 100 cycles with a pass");
    check_stats();
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    rst_noc_n = 1'b0;
    tile_rst_sync_n = 1'b0;
    fw_written = 1'b0;
    cfg = '0;
    cfg.tenant = Tenant;
    cfg.class_threshold = Threshold;
    allow_all();
    cfg_log_time.push_back(0);
    cfg_log.push_back(cfg);
    for (int c = 0; c < 2; c++) sending[c] = null;
    repeat (5) @(posedge clk);
    rst_noc_n <= 1'b1;
    repeat (3) @(posedge clk);
    tile_rst_sync_n <= 1'b1;
    repeat (3) @(posedge clk);
    $display("ni_init: case %s", case_name);
    case (case_name)
      "random": case_random();
      "same_id_reverse": case_same_id_reverse();
      "tables_full": case_tables_full();
      "throughput": case_throughput();
      "write_table_full": case_write_table_full();
      "bursts": case_bursts();
      "decode_err": case_decode_err();
      "fw_write": case_fw_write();
      "fw_read_held": case_fw_read_held();
      "tile_reset": case_tile_reset();
      "tile_reset_orphan": case_tile_reset_orphan();
      "reg_limit": case_reg_limit();
      "reg_soft": case_reg_soft();
      "reg_rate_zero": case_reg_rate_zero();
      "reg_large": case_reg_large();
      "reg_settings": case_reg_settings();
      "reg_tile_reset": case_reg_tile_reset();
      "reg_escalate": case_reg_escalate();
      default: fail({"unknown case ", case_name});
    endcase
    $display("ni_init: %0d reads, %0d writes, %0d request packets", reads_done, writes_done,
             request_packets);
    if (errors == 0) $display("PASS ni_init_%s", case_name);
    else $display("FAIL ni_init_%s", case_name);
    $finish;
  end

endmodule
