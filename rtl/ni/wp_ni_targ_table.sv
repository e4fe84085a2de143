// Target tracking table with per-ID order links

module wp_ni_targ_table
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned RESERVE = 4,
    parameter bit FILL_STAGE = 1'b1,
    localparam int unsigned IDX_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk_noc,
    input logic rst_noc_n,

    // Allocation
    output logic                  alloc_ready_lat,
    output logic                  alloc_ready_bulk,
    output logic      [IDX_W-1:0] alloc_index,
    input  logic                  alloc_valid,
    input  logic                  alloc_bulk,
    input  ent_info_t             alloc_info,

    // Subordinate response match
    input  logic                                 rsp_valid,
    input  logic      [wp_axi_pkg::TGT_ID_W-1:0] rsp_id,
    input  logic                                 rsp_last,
    input  logic      [                     1:0] rsp_code,
    output logic                                 rsp_hit,
    output logic      [               IDX_W-1:0] rsp_index,
    output logic                                 rsp_answered,
    output ent_info_t                            rsp_info,

    // Read data written into the assembly buffer
    input logic             fill_done_valid,
    input logic [IDX_W-1:0] fill_done_index,

    // Fence and tile reset
    input logic answer_all,
    input logic flush_all,

    // Responses injected, one port per class
    input logic [NUM_CLASSES-1:0]            release_valid,
    input logic [NUM_CLASSES-1:0][IDX_W-1:0] release_index,

    // State seen by the injectors and checkers
    output logic      [ENTRIES-1:0]      pending,
    output logic      [ENTRIES-1:0]      bulk,
    output logic      [ENTRIES-1:0]      answered,
    output logic      [ENTRIES-1:0][1:0] code,
    output ent_info_t [ENTRIES-1:0]      info,
    output logic                         outstanding,
    output logic      [COUNT_W-1:0]      busy_count,
    output logic      [COUNT_W-1:0]      bulk_count
);

  localparam int unsigned ID_W = wp_axi_pkg::TGT_ID_W;

  logic [ENTRIES-1:0] chain_q;
  logic [ENTRIES-1:0] oldest_q;
  logic [ENTRIES-1:0] has_next_q;
  logic [ENTRIES-1:0][IDX_W-1:0] next_q;
  logic [ENTRIES-1:0] filling_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0] answered_q;
  logic [ENTRIES-1:0] bulk_q;
  logic [ENTRIES-1:0][1:0] code_q;
  ent_info_t [ENTRIES-1:0] info_q;
  logic [COUNT_W-1:0] free_count_q;
  logic [COUNT_W-1:0] bulk_count_q;
  logic alloc_last_q;

  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] alloc_onehot;
  logic [ENTRIES-1:0] young_hit;
  logic [ENTRIES-1:0] young_live;
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] leave;
  logic [ENTRIES-1:0] successor;
  logic [ENTRIES-1:0] release_hit;
  logic [ENTRIES-1:0] fill_hit;
  logic [IDX_W-1:0] match_next;
  logic match_has_next;
  logic any_free;
  logic new_oldest;
  logic [ID_W-1:0] alloc_id;
  logic [COUNT_W-1:0] free_now;
  logic [COUNT_W-1:0] bulk_now;
  logic [COUNT_W:0] free_margin;

  assign busy = chain_q | filling_q | pending_q;
  assign alloc_id = {alloc_info.rsp.src, alloc_info.rsp.axi_id};

  // Pick the lowest free entry
  always_comb begin
    alloc_index = '0;
    any_free = 1'b0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!busy[entry]) begin
        alloc_index = IDX_W'(entry);
        any_free = 1'b1;
      end
    end
  end

  // Hold back entries for the latency class; the count lags one allocation
  assign free_margin = {1'b0, free_count_q} - (COUNT_W + 1)'(alloc_last_q);
  assign alloc_ready_lat = any_free;
  assign alloc_ready_bulk = any_free && (free_margin > (COUNT_W + 1)'(RESERVE));

  // Compare IDs against every entry
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      young_hit[entry] = chain_q[entry] && !has_next_q[entry] &&
          ({info_q[entry].rsp.src, info_q[entry].rsp.axi_id} == alloc_id);
      match[entry] = rsp_valid && chain_q[entry] && oldest_q[entry] &&
          ({info_q[entry].rsp.src, info_q[entry].rsp.axi_id} == rsp_id);
      alloc_onehot[entry] = alloc_valid && (alloc_index == IDX_W'(entry));
      release_hit[entry] = (release_valid[0] && release_index[0] == IDX_W'(entry)) ||
          (release_valid[1] && release_index[1] == IDX_W'(entry));
      fill_hit[entry] = fill_done_valid && (fill_done_index == IDX_W'(entry));
    end
  end

  assign leave = match & {ENTRIES{rsp_last}};
  assign young_live = young_hit & ~leave;
  assign new_oldest = (young_live == '0);

  // Read out the matching entry
  always_comb begin
    rsp_hit = (match != '0);
    rsp_index = '0;
    rsp_answered = 1'b0;
    rsp_info = '0;
    match_next = '0;
    match_has_next = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (match[entry]) begin
        rsp_index = rsp_index | IDX_W'(entry);
        rsp_answered = rsp_answered | answered_q[entry];
        rsp_info = rsp_info | info_q[entry];
        match_next = match_next | next_q[entry];
        match_has_next = match_has_next | has_next_q[entry];
      end
    end
  end

  // Hand the oldest mark to the next entry of the ID
  always_comb begin
    successor = '0;
    if (rsp_hit && rsp_last && match_has_next) begin
      successor[match_next] = 1'b1;
    end
  end

  // Entry state
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      chain_q <= '0;
      oldest_q <= '0;
      has_next_q <= '0;
      next_q <= '0;
      filling_q <= '0;
      pending_q <= '0;
      answered_q <= '0;
      bulk_q <= '0;
      code_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (alloc_onehot[entry]) begin
          chain_q[entry] <= 1'b1;
          oldest_q[entry] <= new_oldest;
          has_next_q[entry] <= 1'b0;
          filling_q[entry] <= 1'b0;
          pending_q[entry] <= 1'b0;
          answered_q[entry] <= 1'b0;
          bulk_q[entry] <= alloc_bulk;
          code_q[entry] <= wp_axi_pkg::RESP_OKAY;
        end else begin
          if (leave[entry]) begin
            chain_q[entry]  <= 1'b0;
            oldest_q[entry] <= 1'b0;
            if (!answered_q[entry]) begin
              if (FILL_STAGE) begin
                filling_q[entry] <= 1'b1;
              end else begin
                pending_q[entry] <= 1'b1;
                code_q[entry] <= rsp_code;
              end
            end
          end else if (chain_q[entry] && (flush_all || (answer_all && !answered_q[entry]))) begin
            if (flush_all) begin
              chain_q[entry]  <= 1'b0;
              oldest_q[entry] <= 1'b0;
            end
            if (!answered_q[entry]) begin
              answered_q[entry] <= 1'b1;
              pending_q[entry] <= 1'b1;
              code_q[entry] <= wp_axi_pkg::RESP_SLVERR;
            end
          end
          if (successor[entry]) begin
            oldest_q[entry] <= 1'b1;
          end
          if (young_live[entry] && alloc_valid) begin
            has_next_q[entry] <= 1'b1;
            next_q[entry] <= alloc_index;
          end
          if (fill_hit[entry]) begin
            filling_q[entry] <= 1'b0;
            pending_q[entry] <= 1'b1;
          end
          if (release_hit[entry]) begin
            pending_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry contents
  always_ff @(posedge clk_noc) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_onehot[entry]) info_q[entry] <= alloc_info;
    end
  end

  // Occupancy, registered
  always_comb begin
    free_now = '0;
    bulk_now = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free_now = free_now + COUNT_W'(!busy[entry]);
      bulk_now = bulk_now + COUNT_W'(busy[entry] && bulk_q[entry]);
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      free_count_q <= COUNT_W'(ENTRIES);
      bulk_count_q <= '0;
      alloc_last_q <= 1'b0;
    end else begin
      free_count_q <= free_now;
      bulk_count_q <= bulk_now;
      alloc_last_q <= alloc_valid;
    end
  end

  assign pending = pending_q;
  assign bulk = bulk_q;
  assign answered = answered_q;
  assign code = code_q;
  assign info = info_q;
  assign outstanding = (chain_q != '0);
  assign busy_count = COUNT_W'(ENTRIES) - free_count_q;
  assign bulk_count = bulk_count_q;

endmodule
