// Reorder buffer data slot state

module wp_ni_rob_slots
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
#(
    // Slots held, below NUM_SLOTS only for a reduced layout block
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic flush,
    input logic fw_mark,

    // Allocation
    output logic       alloc_ready,
    output slot_t      alloc_slot,
    input  logic       alloc_valid,
    input  slot_desc_t alloc_desc,
    input  logic       alloc_first,
    input  rd_idx_t    alloc_owner,
    input  logic       link_valid,
    input  slot_t      link_slot,

    // Injection: packet offered, or chunk answered locally
    input logic  [NUM_CLASSES-1:0]      offer_valid,
    input slot_t [NUM_CLASSES-1:0]      offer_slot,
    input logic  [NUM_CLASSES-1:0]      local_valid,
    input slot_t [NUM_CLASSES-1:0]      local_slot,
    input logic  [NUM_CLASSES-1:0][1:0] local_resp,

    // Responses
    input logic                rsp_codes_valid,
    input slot_t               rsp_codes_slot,
    input logic  [CODES_W-1:0] rsp_codes,
    input logic                rsp_fill_valid,
    input slot_t               rsp_fill_slot,

    // R path
    input  logic                          release_valid,
    input  slot_t                         release_slot,
    input  slot_t                         state_slot,
    output logic                          state_filled,
    output logic                          state_local,
    output logic       [             1:0] state_local_resp,
    input  slot_t                         desc_slot,
    output slot_desc_t                    desc,
    input  slot_t                         codes_slot,
    input  flit_idx_t                     codes_flit,
    output logic       [FLIT_CODES_W-1:0] codes,

    // First chunk of an entry filled
    output logic    [2:0] first_filled_valid,
    output rd_idx_t [2:0] first_filled_entry,

    output logic drain_busy
);

  logic [SLOTS-1:0] free_q;
  logic [SLOTS-1:0] filled_q;
  logic [SLOTS-1:0] local_q;
  logic [SLOTS-1:0] in_flight_q;
  logic [SLOTS-1:0] orphan_q;
  logic [SLOTS-1:0] drain_q;
  logic [SLOTS-1:0] first_q;
  logic [1:0] local_resp_q[SLOTS];
  rd_idx_t owner_q[SLOTS];
  slot_desc_t desc_q[SLOTS];
  logic [CODES_W-1:0] codes_q[SLOTS];

  // Lowest free slot, searched in the cycle before and held in registers, because the search
  // over every slot left too little of the cycle for the allocator behind the port
  logic [SLOTS-1:0] free_next;
  logic [6:0] free_find_next;
  logic alloc_ready_q;
  slot_t alloc_slot_q;

  assign free_find_next = first_set(64'(free_next));
  assign alloc_ready = alloc_ready_q;
  assign alloc_slot = alloc_slot_q;

  // Next state of the in-flight set, also used by the drain mark
  logic [SLOTS-1:0] in_flight_set;
  logic [SLOTS-1:0] in_flight_clear;
  logic [SLOTS-1:0] in_flight_next;

  always_comb begin
    in_flight_set   = '0;
    in_flight_clear = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (offer_valid[c]) in_flight_set[offer_slot[c]] = 1'b1;
    end
    if (rsp_fill_valid) in_flight_clear[rsp_fill_slot] = 1'b1;
    in_flight_next = (in_flight_q | in_flight_set) & ~in_flight_clear;
  end

  // Next free set
  always_comb begin
    free_next = free_q;
    if (flush) begin
      free_next = free_q | ~in_flight_next;
    end else begin
      if (alloc_valid) begin
        free_next[alloc_slot] = 1'b0;
      end
      if (release_valid) begin
        free_next[release_slot] = 1'b1;
      end
      if (rsp_fill_valid && orphan_q[rsp_fill_slot]) begin
        free_next[rsp_fill_slot] = 1'b1;
      end
    end
  end

  // Next drain set
  logic [SLOTS-1:0] drain_next;
  logic drain_busy_q;

  assign drain_next = fw_mark ? in_flight_next : (drain_q & in_flight_next);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      free_q <= '1;
      alloc_ready_q <= 1'b1;
      alloc_slot_q <= '0;
      drain_q <= '0;
      drain_busy_q <= 1'b0;
    end else begin
      free_q <= free_next;
      alloc_ready_q <= free_find_next[6];
      alloc_slot_q <= free_find_next[SLOT_W-1:0];
      drain_q <= drain_next;
      drain_busy_q <= |drain_next;
    end
  end

  // Update slot flags
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      filled_q <= '0;
      local_q <= '0;
      in_flight_q <= '0;
      orphan_q <= '0;
      first_q <= '0;
    end else begin
      in_flight_q <= in_flight_next;
      if (flush) begin
        orphan_q <= in_flight_next;
        filled_q <= '0;
      end else begin
        if (alloc_valid) begin
          filled_q[alloc_slot] <= 1'b0;
          local_q[alloc_slot]  <= 1'b0;
          orphan_q[alloc_slot] <= 1'b0;
          first_q[alloc_slot]  <= alloc_first;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (local_valid[c]) begin
            filled_q[local_slot[c]] <= 1'b1;
            local_q[local_slot[c]]  <= 1'b1;
          end
        end
        if (release_valid) begin
          filled_q[release_slot] <= 1'b0;
        end
        // A response to an orphaned slot frees it
        if (rsp_fill_valid) begin
          if (orphan_q[rsp_fill_slot]) begin
            orphan_q[rsp_fill_slot] <= 1'b0;
          end else begin
            filled_q[rsp_fill_slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot payload
  always_ff @(posedge clk_noc) begin
    if (alloc_valid) begin
      desc_q[alloc_slot]  <= alloc_desc;
      owner_q[alloc_slot] <= alloc_owner;
    end
    if (link_valid) begin
      desc_q[link_slot].next <= alloc_slot;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (local_valid[c]) begin
        local_resp_q[local_slot[c]] <= local_resp[c];
      end
    end
    if (rsp_codes_valid) begin
      codes_q[rsp_codes_slot] <= rsp_codes;
    end
  end

  // Read ports
  logic [CODES_W-1:0] slot_codes;

  assign state_filled = filled_q[state_slot];
  assign state_local = local_q[state_slot];
  assign state_local_resp = local_resp_q[state_slot];
  assign desc = desc_q[desc_slot];
  assign slot_codes = codes_q[codes_slot];
  assign codes = slot_codes[codes_flit*FLIT_CODES_W+:FLIT_CODES_W];

  // Report first chunks filled to the read table
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      first_filled_valid[c] = local_valid[c] && first_q[local_slot[c]] && !flush;
      first_filled_entry[c] = owner_q[local_slot[c]];
    end
    first_filled_valid[2] = rsp_fill_valid && first_q[rsp_fill_slot] &&
        !orphan_q[rsp_fill_slot] && !flush;
    first_filled_entry[2] = owner_q[rsp_fill_slot];
  end

  assign drain_busy = drain_busy_q;
endmodule
