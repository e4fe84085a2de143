// Initiator interface checker

module wp_ni_init_checker
  import wp_pkg::*;
  import wp_axi_pkg::*;
  import wp_ni_init_pkg::*;
#(
    parameter bit HAS_REGULATORS = 1'b0,
    parameter bit HAS_CDC = 1'b1,
    parameter int unsigned NUM_RAMS = 3
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_rst_sync_n,
    input ini256_req_t tile_ni_axi_req,
    input ini256_rsp_t ni_tile_axi_rsp,
    input logic [NUM_CLASSES-1:0] ni_node_req_valid,
    input flit_t [NUM_CLASSES-1:0] ni_node_req_flit,
    input logic [NUM_CLASSES-1:0] node_ni_req_ready,
    input logic [NUM_CLASSES-1:0] node_ni_rsp_valid,
    input logic [NUM_CLASSES-1:0] ni_node_rsp_ready,
    input logic [NUM_SLOTS-1:0] slot_free,
    input logic [NUM_SLOTS-1:0] slot_in_flight,
    input logic [NUM_SLOTS-1:0] slot_filled,
    input logic rsp_fill_valid,
    input slot_t rsp_fill_slot,
    input logic rsp_codes_valid,
    input slot_t rsp_codes_slot,
    input logic alloc_valid,
    input logic alloc_ready,
    input logic ram_read,
    input slot_t state_slot,
    input logic [RD_ENTRIES-1:0] rd_valid,
    input logic [WR_ENTRIES-1:0] wr_valid,
    input logic rsp_wr_valid,
    input wr_idx_t rsp_wr_entry,
    input logic rd_alloc_valid,
    input rd_idx_t rd_alloc_entry,
    input logic wr_alloc_valid,
    input wr_idx_t wr_alloc_entry,
    input logic w_last_expected,
    input logic [NUM_RAMS-1:0] ram_write_enable,
    input logic [NUM_RAMS-1:0][RAM_ADDR_W-1:0] ram_write_addr,
    input logic [NUM_RAMS-1:0] ram_read_enable,
    input logic [NUM_RAMS-1:0][RAM_ADDR_W-1:0] ram_read_addr,
    input logic req_read_entry_live,
    input logic wbuf_read_full,
    input logic [NUM_CLASSES-1:0] wbuf_readers,
    input logic [NUM_CLASSES-1:0] ready_push_valid,
    input logic [NUM_CLASSES-1:0] ready_push_ready,
    input logic r_push_valid,
    input logic r_push_ready,
    input logic flush,
    input logic [3*NUM_CLASSES+2:0] read_backlog,
    input ini_cfg_t regs_ni_cfg,
    input logic [NUM_CLASSES-1:0] reg_pass,
    input logic [NUM_CLASSES-1:0][URGENCY_W-1:0] reg_urgency,
    input logic [NUM_CLASSES-1:0] reg_spend
);

  logic live;
  assign live = rst_noc_n && tile_rst_sync_n;

  // Manager channels: valid held until ready, payload stable
  if (HAS_CDC) begin : g_hold
    ar_stable :
    assert property (@(posedge clk_noc) disable iff (!live)
      tile_ni_axi_req.ar_valid && !ni_tile_axi_rsp.ar_ready |=>
        tile_ni_axi_req.ar_valid && $stable(
        tile_ni_axi_req.ar
    ));
    aw_stable :
    assert property (@(posedge clk_noc) disable iff (!live)
      tile_ni_axi_req.aw_valid && !ni_tile_axi_rsp.aw_ready |=>
        tile_ni_axi_req.aw_valid && $stable(
        tile_ni_axi_req.aw
    ));
    w_stable :
    assert property (@(posedge clk_noc) disable iff (!live)
      tile_ni_axi_req.w_valid && !ni_tile_axi_rsp.w_ready |=>
        tile_ni_axi_req.w_valid && $stable(
        tile_ni_axi_req.w
    ));
  end else begin : g_hold_late
    // Check each hold two cycles late and excuse one that a tile reset following it breaks.
    // Without clock crossing the tile drops its valids at once and the interface sees that
    // reset two cycles later.
    localparam int unsigned TILE_RESET_LAG = 2;

    ar_stable :
    assert property (@(posedge clk_noc) disable iff (!live)
      $past(live && tile_ni_axi_req.ar_valid && !ni_tile_axi_rsp.ar_ready, TILE_RESET_LAG + 1) |->
        $past(tile_ni_axi_req.ar_valid, TILE_RESET_LAG) &&
        $past(tile_ni_axi_req.ar, TILE_RESET_LAG) == $past(tile_ni_axi_req.ar, TILE_RESET_LAG + 1));
    aw_stable :
    assert property (@(posedge clk_noc) disable iff (!live)
      $past(live && tile_ni_axi_req.aw_valid && !ni_tile_axi_rsp.aw_ready, TILE_RESET_LAG + 1) |->
        $past(tile_ni_axi_req.aw_valid, TILE_RESET_LAG) &&
        $past(tile_ni_axi_req.aw, TILE_RESET_LAG) == $past(tile_ni_axi_req.aw, TILE_RESET_LAG + 1));
    w_stable :
    assert property (@(posedge clk_noc) disable iff (!live)
      $past(live && tile_ni_axi_req.w_valid && !ni_tile_axi_rsp.w_ready, TILE_RESET_LAG + 1) |->
        $past(tile_ni_axi_req.w_valid, TILE_RESET_LAG) &&
        $past(tile_ni_axi_req.w, TILE_RESET_LAG) == $past(tile_ni_axi_req.w, TILE_RESET_LAG + 1));
  end

  // Subordinate channels driven by the interface
  r_stable :
  assert property (@(posedge clk_noc) disable iff (!live)
    ni_tile_axi_rsp.r_valid && !tile_ni_axi_req.r_ready |=>
      ni_tile_axi_rsp.r_valid && $stable(
      ni_tile_axi_rsp.r
  ));
  b_stable :
  assert property (@(posedge clk_noc) disable iff (!live)
    ni_tile_axi_rsp.b_valid && !tile_ni_axi_req.b_ready |=>
      ni_tile_axi_rsp.b_valid && $stable(
      ni_tile_axi_rsp.b
  ));

  // Ports closed during a reset
  closed_in_reset :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    !tile_rst_sync_n |-> !(ni_tile_axi_rsp.ar_ready || ni_tile_axi_rsp.aw_ready ||
      ni_tile_axi_rsp.w_ready || ni_tile_axi_rsp.r_valid || ni_tile_axi_rsp.b_valid));

  // WLAST on the last beat of each write
  wlast_position :
  assert property (@(posedge clk_noc) disable iff (!live)
    tile_ni_axi_req.w_valid && ni_tile_axi_rsp.w_ready |->
      tile_ni_axi_req.w.last == w_last_expected);

  // Request streams: valid held, flit stable, packets contiguous
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_stream
    logic in_packet_q;

    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        in_packet_q <= 1'b0;
      end else if (ni_node_req_valid[c] && node_ni_req_ready[c]) begin
        in_packet_q <= !ni_node_req_flit[c].tail;
      end
    end

    stream_stable :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_node_req_valid[c] && !node_ni_req_ready[c] |=>
        ni_node_req_valid[c] && $stable(
        ni_node_req_flit[c]
    ));
    stream_head_first :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_node_req_valid[c] |-> ni_node_req_flit[c].head == !in_packet_q);
    stream_vc :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_node_req_valid[c] |-> ni_node_req_flit[c].vc == vc_of(
        traffic_class_e'(c), MSG_REQUEST
    ));
    rsp_ready_only_with_valid :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_node_rsp_ready[c] |-> node_ni_rsp_valid[c]);

    // Regulator: no packet leaves in limit mode without a pass, and the head carries the urgency
    reg_limit_pass :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      reg_spend[c] && regs_ni_cfg.bucket[c].enable &&
        (regs_ni_cfg.bucket[c].mode == REG_MODE_LIMIT) |-> reg_pass[c]);
    reg_known :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !$isunknown(
        {reg_pass[c], reg_urgency[c]}
    ));
    reg_head_urgency :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) reg_spend[c] |=> payload_to_head(
        ni_node_req_flit[c].payload
    ).urgency == $past(
        reg_urgency[c]
    ));
    if (!HAS_REGULATORS) begin : g_no_regulator
      reg_urgency_zero :
      assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
        ni_node_req_valid[c] && ni_node_req_flit[c].head |->
          payload_to_head(
          ni_node_req_flit[c].payload
      ).urgency == '0);
    end
  end

  // A response sinks in one cycle unless the other stream is served
  rsp_sinks :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    |node_ni_rsp_valid |-> |(ni_node_rsp_ready & node_ni_rsp_valid));

  // Slot and table invariants
  in_flight_not_free :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) (slot_in_flight & slot_free) == '0);
  no_rsp_to_free_slot :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    rsp_fill_valid |-> !slot_free[rsp_fill_slot] && slot_in_flight[rsp_fill_slot]);
  no_codes_to_free_slot :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    rsp_codes_valid |-> !slot_free[rsp_codes_slot]);
  alloc_only_free :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) alloc_valid |-> alloc_ready);
  read_only_filled :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    ram_read |-> slot_filled[state_slot] && !slot_free[state_slot]);
  rd_alloc_only_free :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    rd_alloc_valid |-> !rd_valid[rd_alloc_entry]);
  wr_alloc_only_free :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    wr_alloc_valid |-> !wr_valid[wr_alloc_entry]);
  no_rsp_to_free_write :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    rsp_wr_valid |-> wr_valid[rsp_wr_entry]);
  read_count :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) $countones(
      rd_valid
  ) <= RD_ENTRIES && $countones(
      ~slot_free
  ) <= NUM_SLOTS);

  // RAM reads never meet a write of the same address, and read only live storage
  for (genvar i = 0; i < NUM_RAMS; i++) begin : g_ram
    ram_no_read_of_write :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ram_read_enable[i] && ram_write_enable[i] |-> ram_read_addr[i] != ram_write_addr[i]);
  end
  req_read_live :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    ram_read_enable[1] |-> req_read_entry_live);
  wbuf_read_only_full :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
    ram_read_enable[2] |-> wbuf_read_full);

  // The write buffer RAM has one read port, and only the stream of the head chunk uses it
  wbuf_one_reader :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) $onehot0(wbuf_readers));

  // Queues fed one cycle after a RAM read count that read as taken
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ready
    ready_push_room :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ready_push_valid[c] |-> ready_push_ready[c]);
  end
  r_push_room :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) r_push_valid |-> r_push_ready);

  // Tile reset leaves no queued, walked or sequenced read behind
  flush_clears_reads :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) flush |=> read_backlog == '0);

  // RLAST on exactly the (len+1)-th beat, and no interleaving on R
  logic [7:0] ar_len_q[256][$];
  logic r_open_q;
  logic [INI_ID_W-1:0] r_id_q;
  int r_beat_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n || !tile_rst_sync_n) begin
      r_open_q <= 1'b0;
      r_beat_q <= 0;
      for (int i = 0; i < 256; i++) ar_len_q[i].delete();
    end else begin
      if (tile_ni_axi_req.ar_valid && ni_tile_axi_rsp.ar_ready) begin
        ar_len_q[tile_ni_axi_req.ar.id].push_back(tile_ni_axi_req.ar.len);
      end
      if (ni_tile_axi_rsp.r_valid && tile_ni_axi_req.r_ready) begin
        automatic logic [INI_ID_W-1:0] id = ni_tile_axi_rsp.r.id;
        r_interleave :
        assert (!r_open_q || id == r_id_q)
        else $error("R beat of ID %0d inside a burst of ID %0d", id, r_id_q);
        r_known :
        assert (ar_len_q[id].size() != 0)
        else $error("R beat of ID %0d without an accepted AR", id);
        if (ar_len_q[id].size() != 0) begin
          r_last :
          assert (ni_tile_axi_rsp.r.last == (r_beat_q == int'(ar_len_q[id][0])))
          else $error("RLAST on beat %0d of a %0d-beat burst", r_beat_q, ar_len_q[id][0] + 1);
        end
        if (ni_tile_axi_rsp.r.last) begin
          r_open_q <= 1'b0;
          r_beat_q <= 0;
          if (ar_len_q[id].size() != 0) void'(ar_len_q[id].pop_front());
        end else begin
          r_open_q <= 1'b1;
          r_id_q   <= id;
          r_beat_q <= r_beat_q + 1;
        end
      end
    end
  end

endmodule
