// Initiator interface checker binding

// Take the build from WP_HAS_CDC, which the harness defines from its top parameters. A unit
// testbench moves the tile valids and the tile reset together as the crossing does, so it
// checks as the default build.
`ifndef WP_HAS_CDC
`define WP_HAS_CDC 1
`endif

bind wp_ni_init wp_ni_init_checker #(
    .HAS_REGULATORS(HAS_REGULATORS),
    .HAS_CDC       (`WP_HAS_CDC)
) ni_init_checker_i (
    .clk_noc          (clk_noc),
    .rst_noc_n        (rst_noc_n),
    .tile_rst_sync_n  (tile_rst_sync_n),
    .tile_ni_axi_req  (tile_ni_axi_req),
    .ni_tile_axi_rsp  (ni_tile_axi_rsp),
    .ni_node_req_valid(ni_node_req_valid),
    .ni_node_req_flit (ni_node_req_flit),
    .node_ni_req_ready(node_ni_req_ready),
    .node_ni_rsp_valid(node_ni_rsp_valid),
    .ni_node_rsp_ready(ni_node_rsp_ready),
    .slot_free        (slots_i.free_q),
    .slot_in_flight   (slots_i.in_flight_q),
    .slot_filled      (slots_i.filled_q),
    .rsp_fill_valid   (rsp_fill_valid),
    .rsp_fill_slot    (rsp_fill_slot),
    .rsp_codes_valid  (rsp_codes_valid),
    .rsp_codes_slot   (rsp_codes_slot),
    .alloc_valid      (alloc_valid),
    .alloc_ready      (alloc_ready),
    .ram_read         (ram_read),
    .state_slot       (state_slot),
    .rd_valid         (rd_table_i.valid_q),
    .wr_valid         (wr_table_i.valid_q),
    .rsp_wr_valid     (rsp_wr_valid),
    .rsp_wr_entry     (rsp_wr_entry),
    .rd_alloc_valid   (rd_table_i.accept),
    .rd_alloc_entry   (rd_table_i.new_entry),
    .wr_alloc_valid   (wr_table_i.accept),
    .wr_alloc_entry   (wr_table_i.new_entry),
    .w_last_expected  (wbuf_i.last_chunk_q && (wbuf_i.beats_left_q == 8'd1)),
    .ram_write_enable ({wbuf_i.flit_done, rd_chunk_i.req_valid && rd_chunk_i.req_ready,
                        ram_write}),
    .ram_write_addr   ({
      RAM_ADDR_W'({wbuf_i.fill_sel_q, wbuf_i.beat_flit_index}),
      RAM_ADDR_W'(rd_chunk_i.req_entry),
      ram_write_addr
    }),
    .ram_read_enable  ({wr_data_read, rd_chunk_i.req_read, ram_read}),
    .ram_read_addr    ({
      RAM_ADDR_W'({wbuf_i.drain_sel_q, wr_data_flit}),
      RAM_ADDR_W'(rd_chunk_i.req_read_entry),
      ram_read_addr
    }),
    .req_read_entry_live(rd_table_i.valid_q[rd_chunk_i.req_read_entry]),
    .wbuf_read_full   (wbuf_i.buf_full_q[wbuf_i.drain_sel_q]),
    .wbuf_readers     (inj_wr_data_read),
    .ready_push_valid ({
      rd_chunk_i.g_class[1].direct || rd_chunk_i.g_class[1].read_in_flight,
      rd_chunk_i.g_class[0].direct || rd_chunk_i.g_class[0].read_in_flight
    }),
    .ready_push_ready ({
      rd_chunk_i.g_class[1].unused_ready_push_ready,
      rd_chunk_i.g_class[0].unused_ready_push_ready
    }),
    .r_push_valid     (rpath_i.queue_push),
    .r_push_ready     (rpath_i.unused_push_ready),
    .flush            (flush),
    .read_backlog     ({
      rd_chunk_i.pending_valid,
      rd_chunk_i.g_class[1].ready_valid,
      rd_chunk_i.g_class[0].ready_valid,
      rd_chunk_i.walk_active_q,
      rd_chunk_i.read_valid_q,
      rpath_i.state_q != 2'd0,
      rpath_i.read_valid_q
    }),
    .regs_ni_cfg      (regs_ni_cfg),
    .reg_pass         (reg_pass),
    .reg_urgency      (reg_urgency),
    .reg_spend        (reg_spend)
);
