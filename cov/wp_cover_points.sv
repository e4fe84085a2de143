// Test plan cover points

module wp_cover_ni_targ
  import wp_pkg::*;
(
    input logic                     clk_noc,
    input logic                     rst_noc_n,
    input logic                     tile_rst_sync_n,
    input logic                     fenced_q,
    input logic                     fence_trip,
    input logic                     wait_over_q,
    input logic [STALL_LIMIT_W-1:0] stall_count_q,
    input logic [STALL_LIMIT_W-1:0] stall_limit,
    input logic                     regs_ni_fence_clear,
    input logic                     request_waiting,
    input logic [NUM_CLASSES-1:0]   cmd_valid,
    input wp_axi_pkg::tgt256_req_t  ni_tile_axi_req,
    input wp_axi_pkg::tgt256_rsp_t  tile_ni_axi_rsp
);

  logic ar_fire;
  logic w_fire;

  assign ar_fire = ni_tile_axi_req.ar_valid && tile_ni_axi_rsp.ar_ready;
  assign w_fire = ni_tile_axi_req.w_valid && tile_ni_axi_rsp.w_ready;

  // Fence set and cleared
  target_fenced :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !fenced_q ##1 fenced_q);

  target_fence_cleared :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      fenced_q && regs_ni_fence_clear ##1 !fenced_q);

  // Intake condition trips the fence while the port made progress within the stall limit
  target_fenced_intake_progress :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !fenced_q && fence_trip && wait_over_q && stall_count_q < stall_limit);

  target_reset_midtraffic :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      request_waiting ##1 !tile_rst_sync_n);

  // Issued W beat with zero strobes after the fence
  target_fence_empty_beat :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      fenced_q && w_fire && ni_tile_axi_req.w.strb == '0);

  // Latency-class read issued while a bulk request waits, marked in AxQOS bit 3
  target_latency_first :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ar_fire && ni_tile_axi_req.ar.qos[3] && cmd_valid[CLASS_BULK]);

endmodule

module wp_cover_qos_reg
  import wp_pkg::*;
(
    input logic                              clk_noc,
    input logic                              rst_noc_n,
    input bucket_cfg_t [NUM_CLASSES-1:0]     regs_reg_cfg,
    input logic        [NUM_CLASSES-1:0]     ni_reg_wait,
    input logic        [NUM_CLASSES-1:0]     ni_reg_spend,
    input logic        [NUM_CLASSES-1:0]     reg_ni_pass
);

  logic [NUM_CLASSES-1:0] held;
  logic [NUM_CLASSES-1:0] limit_mode;
  logic [NUM_CLASSES-1:0] limit_spend;
  logic [NUM_CLASSES-1:0] soft_spend;
  logic [NUM_CLASSES-1:0] off_spend;
  logic [NUM_CLASSES-1:0] depth_zero_spend;
  logic [NUM_CLASSES-1:0] rate_zero_spend;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      held[c] = ni_reg_wait[c] && !reg_ni_pass[c];
      limit_mode[c] = regs_reg_cfg[c].enable && regs_reg_cfg[c].mode == REG_MODE_LIMIT;
      limit_spend[c] = ni_reg_spend[c] && limit_mode[c];
      soft_spend[c] = ni_reg_spend[c] && regs_reg_cfg[c].enable &&
          regs_reg_cfg[c].mode == REG_MODE_SOFT;
      off_spend[c] = ni_reg_spend[c] && !regs_reg_cfg[c].enable;
      depth_zero_spend[c] = limit_spend[c] && regs_reg_cfg[c].depth == '0;
      rate_zero_spend[c] = limit_spend[c] && regs_reg_cfg[c].rate == '0;
    end
  end

  // Modes and settings with traffic
  regulator_limit_held :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) (held & limit_mode) != '0);

  regulator_soft :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) soft_spend != '0);

  regulator_disabled :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) off_spend != '0);

  regulator_depth_zero :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) depth_zero_spend != '0);

  regulator_rate_zero :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) rate_zero_spend != '0);

  regulator_rewritten :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_reg_wait != '0 && $changed(regs_reg_cfg));

endmodule

module wp_cover_regs_node (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic log_overflow,
    input logic log_clear
);

  // Error log overflow and clear
  error_log_overflow :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !log_overflow ##1 log_overflow);

  error_log_cleared :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      log_overflow && log_clear ##1 !log_overflow);

endmodule

module wp_cover_regs (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic irq_error
);

  interrupt_raised :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !irq_error ##1 irq_error);

  interrupt_lowered :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      irq_error ##1 !irq_error);

endmodule

module wp_cover_router_setup
  import wp_pkg::*;
(
    input logic                              clk_noc,
    input logic                              rst_noc_n,
    input logic [NUM_DIRS-1:0][NUM_VCS-1:0]  bypass_alloc_claim_setup,
    input logic [NUM_DIRS-1:0][NUM_VCS-1:0]  bypass_alloc_release_trav
);

  // Output VC claimed and released by a passing packet
  bypass_claim :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) bypass_alloc_claim_setup != '0);

  bypass_release :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) bypass_alloc_release_trav != '0);

endmodule

module wp_cover_router
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input logic                                                     clk_noc,
    input logic                                                     rst_noc_n,
    input coord_t                                                   router_x,
    input coord_t                                                   router_y,
    input link_t      [NUM_PORTS-1:0]                               link_rtr_flit,
    input link_t      [NUM_PORTS-1:0]                               rtr_link_flit,
    input ssr_t       [ NUM_DIRS-1:0][HOP_LIMIT-1:0]                link_rtr_ssr,
    input ssr_t       [ NUM_DIRS-1:0]                               alloc_bypass_ssr_setup,
    input logic       [ NUM_DIRS-1:0]                               bypass_alloc_local_win_setup,
    input logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_credit_pass_setup,
    input logic       [ NUM_DIRS-1:0]                               bypass_input_pass_q,
    input rtr_plan_t  [ NUM_DIRS-1:0]                               bypass_input_plan_q,
    input logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_credit_land_trav,
    input logic       [ NUM_DIRS-1:0]                               bypass_alloc_hint_q,
    input rtr_front_t [NUM_PORTS-1:0][  NUM_VCS-1:0]                input_alloc_front_setup,
    input rtr_cand_t  [NUM_PORTS-1:0]                               alloc_setup_cand,
    input logic       [NUM_PORTS-1:0]                               setup_qualified,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                setup_alloc_aged_q,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_input_grant_q,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                alloc_credit_spend_setup,
    input logic       [ NUM_DIRS-1:0][  NUM_VCS-1:0]                bypass_credit_spend_setup,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][CREDIT_W-1:0] credit_alloc_count_q
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned STREAM_RUN = 8;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic int unsigned opposite(int unsigned dir);
    return (dir + 2) % NUM_DIRS;
  endfunction

  function automatic logic east_west(int unsigned dir);
    return (dir == int'(PORT_EAST)) || (dir == int'(PORT_WEST));
  endfunction

  // Ranking of each link at both ends, aged first and then nearest, distance -1 for none
  int out_top[NUM_DIRS];
  int in_top[NUM_DIRS];
  logic [NUM_DIRS-1:0] far_aged_wins;
  logic [NUM_DIRS-1:0] top_stopped_idle;
  logic [NUM_DIRS-1:0] pass_turns_at_stop;
  logic [NUM_DIRS-1:0] lands_from_limit;

  always_comb begin
    for (int unsigned in_dir = 0; in_dir < NUM_DIRS; in_dir++) begin
      int unsigned out_dir;
      int nearest;
      int nearest_aged;
      int in_nearest;
      int in_nearest_aged;
      ssr_t top;
      out_dir = opposite(in_dir);
      nearest = -1;
      nearest_aged = -1;
      in_nearest = -1;
      in_nearest_aged = -1;

      // Rank the requests for the outgoing link, the local winner at distance 0
      if (alloc_bypass_ssr_setup[out_dir].valid) begin
        nearest = 0;
        if (alloc_bypass_ssr_setup[out_dir].aged) nearest_aged = 0;
      end
      for (int distance = 1; distance < int'(HOP_LIMIT); distance++) begin
        if (link_rtr_ssr[in_dir][distance-1].valid &&
            link_rtr_ssr[in_dir][distance-1].hops > hops_t'(distance)) begin
          if (nearest < 0) nearest = distance;
          if (nearest_aged < 0 && link_rtr_ssr[in_dir][distance-1].aged) nearest_aged = distance;
        end
      end
      out_top[in_dir] = (nearest_aged >= 0) ? nearest_aged : nearest;

      // Rank the requests for the incoming link, those that stop here included
      for (int distance = 1; distance <= int'(HOP_LIMIT); distance++) begin
        if (link_rtr_ssr[in_dir][distance-1].valid &&
            link_rtr_ssr[in_dir][distance-1].hops >= hops_t'(distance)) begin
          if (in_nearest < 0) in_nearest = distance;
          if (in_nearest_aged < 0 && link_rtr_ssr[in_dir][distance-1].aged) begin
            in_nearest_aged = distance;
          end
        end
      end
      in_top[in_dir] = (in_nearest_aged >= 0) ? in_nearest_aged : in_nearest;
      top = (in_top[in_dir] > 0) ? link_rtr_ssr[in_dir][in_top[in_dir]-1] : '0;

      // Farther aged request above a nearer one, and carried on the link
      far_aged_wins[in_dir] = nearest_aged > 0 && nearest < nearest_aged &&
          bypass_credit_pass_setup[in_dir] != '0;

      // Top request that reached this router and cannot pass, with the local winner below it
      top_stopped_idle[in_dir] = out_top[in_dir] > 0 && in_top[in_dir] == out_top[in_dir] &&
          alloc_bypass_ssr_setup[out_dir].valid && !bypass_alloc_local_win_setup[out_dir] &&
          bypass_credit_pass_setup[in_dir] == '0;

      // Passing head whose planned stop is the router where it turns
      pass_turns_at_stop[in_dir] = bypass_credit_pass_setup[in_dir] != '0 && top.head &&
          east_west(in_dir) && top.dst_y != router_y &&
          int'(top.hops) - in_top[in_dir] ==
          ((top.dst_x > router_x) ? int'(top.dst_x - router_x) : int'(router_x - top.dst_x));

      // Flit planned to land here from the hop limit of links away
      lands_from_limit[in_dir] = HOP_LIMIT > 1 && in_top[in_dir] == int'(HOP_LIMIT) &&
          top.hops == hops_t'(HOP_LIMIT);
    end
  end

  // Keep the setup decisions for the traversal cycle
  logic [NUM_DIRS-1:0] pass_turns_at_stop_q;
  logic [NUM_DIRS-1:0] lands_from_limit_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      pass_turns_at_stop_q <= '0;
      lands_from_limit_q <= '0;
    end else begin
      pass_turns_at_stop_q <= pass_turns_at_stop;
      lands_from_limit_q <= lands_from_limit;
    end
  end

  // Rebuild the occupancy of every input VC and the packets whose head passed
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] occupancy_q;
  count_t [NUM_PORTS-1:0][NUM_VCS-1:0] occupancy_next;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] head_passed_q;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] head_turns_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        logic written;
        written = link_rtr_flit[port].valid && link_rtr_flit[port].flit.vc == vc_t'(vc) &&
            !(port < NUM_DIRS && bypass_input_pass_q[port%NUM_DIRS]);
        occupancy_next[port][vc] = occupancy_q[port][vc] + count_t'(written) -
            count_t'(alloc_input_grant_q[port][vc]);
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      occupancy_q <= '0;
      head_passed_q <= '0;
      head_turns_q <= '0;
    end else begin
      occupancy_q <= occupancy_next;
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        if (link_rtr_flit[dir].valid) begin
          if (link_rtr_flit[dir].flit.tail) begin
            head_passed_q[dir][link_rtr_flit[dir].flit.vc] <= 1'b0;
            head_turns_q[dir][link_rtr_flit[dir].flit.vc] <= 1'b0;
          end else if (link_rtr_flit[dir].flit.head) begin
            head_passed_q[dir][link_rtr_flit[dir].flit.vc] <= bypass_input_pass_q[dir];
            head_turns_q[dir][link_rtr_flit[dir].flit.vc] <= bypass_input_pass_q[dir] &&
                east_west(dir) && bypass_input_plan_q[dir].dst_y != router_y;
          end
        end
      end
    end
  end

  // Landings, unused grants and body flits cut short behind a passing head
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] last_slot;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] body_cut;
  logic [NUM_DIRS-1:0][NUM_VCS-1:0] body_cut_turn;
  logic [NUM_DIRS-1:0] grant_unused_turn;
  logic [NUM_DIRS-1:0] limit_landed;

  always_comb begin
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        last_slot[dir][vc] = bypass_credit_land_trav[dir][vc] &&
            occupancy_next[dir][vc] == count_t'(VC_DEPTH);
        body_cut[dir][vc] = bypass_credit_land_trav[dir][vc] && !link_rtr_flit[dir].flit.head &&
            head_passed_q[dir][vc];
        body_cut_turn[dir][vc] = body_cut[dir][vc] && head_turns_q[dir][vc];
      end
      grant_unused_turn[dir] = pass_turns_at_stop_q[dir] && !link_rtr_flit[dir].valid;
      limit_landed[dir] = lands_from_limit_q[dir] && link_rtr_flit[dir].valid &&
          !bypass_input_pass_q[dir];
    end
  end

  // Last credits spent and the candidate of the next setup cycle refused
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] last_local_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] last_passing_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] refused;

  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        refused[out][vc] = alloc_setup_cand[out].valid && alloc_setup_cand[out].vc == vc_t'(vc) &&
            !setup_qualified[out];
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      last_local_q <= '0;
      last_passing_q <= '0;
    end else begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          last_local_q[out][vc] <= alloc_credit_spend_setup[out][vc] &&
              credit_alloc_count_q[out][vc] == CREDIT_W'(1);
          last_passing_q[out][vc] <= out < NUM_DIRS && bypass_credit_spend_setup[out%NUM_DIRS][vc] &&
              credit_alloc_count_q[out][vc] == CREDIT_W'(1);
        end
      end
    end
  end

  // Bulk front flits kept out by a latency hint
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] hint_masked;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] hint_masked_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        hint_masked[port][vc] = input_alloc_front_setup[port][vc].valid && vc_t'(vc) >= vc_t'(2) &&
            !setup_alloc_aged_q[port][vc] &&
            (input_alloc_front_setup[port][vc].plan.route[NUM_DIRS-1:0] & bypass_alloc_hint_q) != '0;
      end
    end
  end

  // Count the cycles in a row that each mesh output carries one VC
  count_t [NUM_DIRS-1:0] run_q;
  vc_t [NUM_DIRS-1:0] run_vc_q;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      hint_masked_q <= '0;
      run_q <= '0;
      run_vc_q <= '0;
    end else begin
      hint_masked_q <= hint_masked;
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
        run_vc_q[dir] <= rtr_link_flit[dir].flit.vc;
        if (!rtr_link_flit[dir].valid) begin
          run_q[dir] <= '0;
        end else if (run_q[dir] == '0 || rtr_link_flit[dir].flit.vc != run_vc_q[dir]) begin
          run_q[dir] <= count_t'(1);
        end else if (run_q[dir] != '1) begin
          run_q[dir] <= run_q[dir] + 1'b1;
        end
      end
    end
  end

  // Bypass corner cases
  bypass_aged_farther_wins :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) far_aged_wins != '0);

  bypass_grant_unused_turn :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) grant_unused_turn != '0);

  landing_last_slot :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) last_slot != '0);

  // Design review cases
  last_credit_refused :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) (last_local_q & refused) != '0);

  passing_took_last_credit :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) (last_passing_q & refused) != '0);

  body_cut_after_pass :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) body_cut != '0);

  body_cut_before_turn :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) body_cut_turn != '0);

  stream_one_vc :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      run_q[0] >= count_t'(STREAM_RUN) || run_q[1] >= count_t'(STREAM_RUN) ||
      run_q[2] >= count_t'(STREAM_RUN) || run_q[3] >= count_t'(STREAM_RUN));

  hint_masks_bulk :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) hint_masked != '0);

  hint_masked_aged :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n)
      (hint_masked_q & setup_alloc_aged_q) != '0);

  top_stopped_link_idle :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) top_stopped_idle != '0);

  hop_limit_traversal :
  cover property (@(posedge clk_noc) disable iff (!rst_noc_n) limit_landed != '0);

endmodule

module wp_cover_async_fifo #(
    parameter int unsigned PTR_W = 4
) (
    input logic             push_clk,
    input logic             push_rst_n,
    input logic [PTR_W-1:0] push_ptr_bin_q,
    input logic             pop_clk,
    input logic             pop_rst_n,
    input logic [PTR_W-1:0] pop_ptr_bin_q
);

  // One side in reset alone while the other has moved its pointer
  fifo_pop_reset_alone :
  cover property (@(posedge push_clk) !pop_rst_n && push_rst_n && push_ptr_bin_q != '0);

  fifo_push_reset_alone :
  cover property (@(posedge pop_clk) !push_rst_n && pop_rst_n && pop_ptr_bin_q != '0);

endmodule

bind wp_ni_targ wp_cover_ni_targ u_cover_points (
    .clk_noc            (clk_noc),
    .rst_noc_n          (rst_noc_n),
    .tile_rst_sync_n    (tile_rst_sync_n),
    .fenced_q           (fenced_q),
    .fence_trip         (fence_trip),
    .wait_over_q        (wait_over_q),
    .stall_count_q      (stall_count_q),
    .stall_limit        (regs_ni_cfg.stall_limit),
    .regs_ni_fence_clear(regs_ni_fence_clear),
    .request_waiting    (request_waiting),
    .cmd_valid          (cmd_valid),
    .ni_tile_axi_req    (ni_tile_axi_req),
    .tile_ni_axi_rsp    (tile_ni_axi_rsp)
);

bind wp_qos_reg wp_cover_qos_reg u_cover_points (
    .clk_noc     (clk_noc),
    .rst_noc_n   (rst_noc_n),
    .regs_reg_cfg(regs_reg_cfg),
    .ni_reg_wait (ni_reg_wait),
    .ni_reg_spend(ni_reg_spend),
    .reg_ni_pass (reg_ni_pass)
);

bind wp_regs_node wp_cover_regs_node u_cover_points (
    .clk_noc     (clk_noc),
    .rst_noc_n   (rst_noc_n),
    .log_overflow(log_q.overflow),
    .log_clear   (log_clear)
);

bind wp_regs wp_cover_regs u_cover_points (
    .clk_noc  (clk_noc),
    .rst_noc_n(rst_regs_n),
    .irq_error(irq_error)
);

bind wp_router_setup wp_cover_router_setup u_cover_points (
    .clk_noc                  (clk_noc),
    .rst_noc_n                (rst_noc_n),
    .bypass_alloc_claim_setup (bypass_alloc_claim_setup),
    .bypass_alloc_release_trav(bypass_alloc_release_trav)
);

bind wp_router wp_cover_router #(
    .HOP_LIMIT(HOP_LIMIT)
) u_cover_points (
    .clk_noc                     (clk_noc),
    .rst_noc_n                   (rst_router_n),
    .router_x                    (router_x),
    .router_y                    (router_y),
    .link_rtr_flit               (link_rtr_flit),
    .rtr_link_flit               (rtr_link_flit),
    .link_rtr_ssr                (link_rtr_ssr),
    .alloc_bypass_ssr_setup      (alloc_bypass_ssr_setup),
    .bypass_alloc_local_win_setup(bypass_alloc_local_win_setup),
    .bypass_credit_pass_setup    (bypass_credit_pass_setup),
    .bypass_input_pass_q         (bypass_input_pass_q),
    .bypass_input_plan_q         (bypass_input_plan_q),
    .bypass_credit_land_trav     (bypass_credit_land_trav),
    .bypass_alloc_hint_q         (bypass_alloc_hint_q),
    .input_alloc_front_setup     (input_alloc_front_setup),
    .alloc_setup_cand            (alloc_setup_cand),
    .setup_qualified             (setup_qualified),
    .setup_alloc_aged_q          (setup_alloc_aged_q),
    .alloc_input_grant_q         (alloc_input_grant_q),
    .alloc_credit_spend_setup    (alloc_credit_spend_setup),
    .bypass_credit_spend_setup   (bypass_credit_spend_setup),
    .credit_alloc_count_q        (credit_alloc_count_q)
);

bind wp_async_fifo wp_cover_async_fifo #(
    .PTR_W(PTR_W)
) u_cover_points (
    .push_clk      (push_clk),
    .push_rst_n    (push_rst_n),
    .push_ptr_bin_q(push_ptr_bin_q),
    .pop_clk       (pop_clk),
    .pop_rst_n     (pop_rst_n),
    .pop_ptr_bin_q (pop_ptr_bin_q)
);
