// Router input port

module wp_router_input
  import wp_pkg::*;
#(
    parameter int unsigned MESH_X    = 6,
    parameter int unsigned MESH_Y    = 6,
    parameter int unsigned HOP_LIMIT = MAX_HOP_LIMIT
) (
    input  logic                                clk_noc,
    input  logic                                rst_noc_n,
    input  coord_t                              router_x,
    input  coord_t                              router_y,
    input  link_t                               link_input_flit,
    input  logic                                bypass_input_pass_q,
    input  logic   [NUM_VCS-1:0]                alloc_input_grant_q,
    output logic   [NUM_VCS-1:0]                input_alloc_valid_setup,
    output logic   [NUM_VCS-1:0]                input_alloc_head_setup,
    output logic   [NUM_VCS-1:0]                input_alloc_tail_setup,
    output logic   [NUM_VCS-1:0][NUM_PORTS-1:0] input_alloc_route_setup,
    output logic   [NUM_VCS-1:0][URGENCY_W-1:0] input_alloc_urgency_setup,
    output logic   [NUM_VCS-1:0][   HOPS_W-1:0] input_alloc_hops_setup,
    output flit_t                               input_xbar_flit_trav
);

  localparam int unsigned TAIL_SLOTS = VC_DEPTH - 1;
  localparam int unsigned SLOT_W = $clog2(TAIL_SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(TAIL_SLOTS + 1);
  localparam int unsigned NODE_ENTRIES = 2 ** NODE_W;

  typedef logic [NUM_PORTS-1:0] port_mask_t;
  typedef logic [HOPS_W-1:0] hops_t;

  typedef struct packed {
    logic   in_mesh;
    coord_t x;
    coord_t y;
  } place_t;

  typedef place_t [NODE_ENTRIES-1:0] place_table_t;

  typedef struct packed {
    port_mask_t route;
    hops_t hops;
    logic [URGENCY_W-1:0] urgency;
    flit_t flit;
  } entry_t;

  // Column and row of every node number
  function automatic place_table_t node_place_table();
    place_table_t table_out;
    for (int unsigned node = 0; node < NODE_ENTRIES; node++) begin
      table_out[node].in_mesh = (node < MESH_X * MESH_Y);
      table_out[node].x = coord_t'(node % MESH_X);
      table_out[node].y = coord_t'(node / MESH_X);
    end
    return table_out;
  endfunction

  localparam place_table_t PLACE_TABLE = node_place_table();

  // Lookahead XY route of an arriving head, a node outside the mesh is ejected
  head_t arrive_head;
  logic arrive_head_unused;
  place_t arrive_place;
  port_mask_t arrive_head_route;
  coord_t arrive_distance;
  hops_t arrive_head_hops;

  assign arrive_head  = payload_to_head(link_input_flit.flit.payload);
  assign arrive_place = PLACE_TABLE[arrive_head.dst];

  always_comb begin
    arrive_head_route = '0;
    if (!arrive_place.in_mesh) arrive_head_route[PORT_LOCAL] = 1'b1;
    else if (arrive_place.x > router_x) arrive_head_route[PORT_EAST] = 1'b1;
    else if (arrive_place.x < router_x) arrive_head_route[PORT_WEST] = 1'b1;
    else if (arrive_place.y > router_y) arrive_head_route[PORT_NORTH] = 1'b1;
    else if (arrive_place.y < router_y) arrive_head_route[PORT_SOUTH] = 1'b1;
    else arrive_head_route[PORT_LOCAL] = 1'b1;
  end

  // Plan the stop on the output: turn, destination or hop limit, whichever is nearest
  always_comb begin
    arrive_distance = '0;
    if (arrive_head_route[PORT_EAST]) arrive_distance = arrive_place.x - router_x;
    if (arrive_head_route[PORT_WEST]) arrive_distance = router_x - arrive_place.x;
    if (arrive_head_route[PORT_NORTH]) arrive_distance = arrive_place.y - router_y;
    if (arrive_head_route[PORT_SOUTH]) arrive_distance = router_y - arrive_place.y;
    if (32'(arrive_distance) > HOP_LIMIT) arrive_head_hops = hops_t'(HOP_LIMIT);
    else arrive_head_hops = hops_t'(arrive_distance);
  end

  // Only the destination and urgency of a head are read here
  assign arrive_head_unused = ^arrive_head;

  flit_t [NUM_VCS-1:0] vc_head_flit;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_vc
    entry_t head_q;
    logic head_valid_q;
    entry_t slot_q[TAIL_SLOTS];
    logic [SLOT_W-1:0] read_ptr_q;
    logic [SLOT_W-1:0] write_ptr_q;
    logic [SLOT_COUNT_W-1:0] slot_count_q;
    port_mask_t held_route_q;
    hops_t held_hops_q;
    logic [URGENCY_W-1:0] held_urgency_q;

    entry_t arrive_entry;
    entry_t front_entry;
    logic seen;
    logic arrive;
    logic pop;
    logic slots_empty;
    logic head_from_arrive;
    logic head_load;
    logic slot_push;
    logic slot_pop;

    // A flit that passes in bypass is seen for its held route but not written
    assign seen = link_input_flit.valid && (link_input_flit.flit.vc == vc_t'(vc));
    assign arrive = seen && !bypass_input_pass_q;
    assign pop = alloc_input_grant_q[vc];
    assign slots_empty = (slot_count_q == '0);
    assign front_entry = slot_q[read_ptr_q];
    // Drive the VC field from the buffer index, so the stored copy can be trimmed
    always_comb begin
      vc_head_flit[vc] = head_q.flit;
      vc_head_flit[vc].vc = vc_t'(vc);
    end

    // Build the stored entry, body flits take the held route
    always_comb begin
      arrive_entry.flit = link_input_flit.flit;
      if (link_input_flit.flit.head) begin
        arrive_entry.route   = arrive_head_route;
        arrive_entry.hops    = arrive_head_hops;
        arrive_entry.urgency = arrive_head.urgency;
      end else begin
        arrive_entry.route   = held_route_q;
        arrive_entry.hops    = held_hops_q;
        arrive_entry.urgency = held_urgency_q;
      end
    end

    // Decide where the arriving flit goes and whether the head register refills
    assign head_from_arrive = arrive && (pop ? slots_empty : !head_valid_q);
    assign slot_pop = pop && !slots_empty;
    assign head_load = head_from_arrive || slot_pop;
    assign slot_push = arrive && !head_from_arrive;

    // Keep the route of the open packet for its body flits. A passing head
    // sets it too, because a later body flit can be cut short here.
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        held_route_q   <= '0;
        held_hops_q    <= '0;
        held_urgency_q <= '0;
      end else if (seen) begin
        if (link_input_flit.flit.tail) begin
          held_route_q   <= '0;
          held_hops_q    <= '0;
          held_urgency_q <= '0;
        end else if (link_input_flit.flit.head) begin
          held_route_q   <= arrive_head_route;
          held_hops_q    <= arrive_head_hops;
          held_urgency_q <= arrive_head.urgency;
        end
      end
    end

    // Track the head register and the slot pointers
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        head_valid_q <= 1'b0;
        read_ptr_q   <= '0;
        write_ptr_q  <= '0;
        slot_count_q <= '0;
      end else begin
        if (head_load) begin
          head_valid_q <= 1'b1;
        end else if (pop) begin
          head_valid_q <= 1'b0;
        end
        if (slot_pop) begin
          read_ptr_q <= (read_ptr_q == SLOT_W'(TAIL_SLOTS - 1)) ? '0 : read_ptr_q + 1'b1;
        end
        if (slot_push) begin
          write_ptr_q <= (write_ptr_q == SLOT_W'(TAIL_SLOTS - 1)) ? '0 : write_ptr_q + 1'b1;
        end
        if (slot_push && !slot_pop) begin
          slot_count_q <= slot_count_q + 1'b1;
        end else if (slot_pop && !slot_push) begin
          slot_count_q <= slot_count_q - 1'b1;
        end
      end
    end

    // Store flits, the payload is not reset
    always_ff @(posedge clk_noc) begin
      if (head_load) begin
        head_q <= slot_pop ? front_entry : arrive_entry;
      end
    end

    for (genvar slot = 0; slot < TAIL_SLOTS; slot++) begin : gen_slot
      always_ff @(posedge clk_noc) begin
        if (slot_push && (write_ptr_q == SLOT_W'(slot))) begin
          slot_q[slot] <= arrive_entry;
        end
      end
    end

    // Offer the next flit while the granted one is still in the head register
    always_comb begin
      if (pop) begin
        input_alloc_valid_setup[vc] = !slots_empty;
        input_alloc_head_setup[vc] = front_entry.flit.head;
        input_alloc_tail_setup[vc] = front_entry.flit.tail;
        input_alloc_route_setup[vc] = front_entry.route;
        input_alloc_urgency_setup[vc] = front_entry.urgency;
        input_alloc_hops_setup[vc] = front_entry.hops;
      end else begin
        input_alloc_valid_setup[vc] = head_valid_q;
        input_alloc_head_setup[vc] = head_q.flit.head;
        input_alloc_tail_setup[vc] = head_q.flit.tail;
        input_alloc_route_setup[vc] = head_q.route;
        input_alloc_urgency_setup[vc] = head_q.urgency;
        input_alloc_hops_setup[vc] = head_q.hops;
      end
    end
  end

  // Read the granted VC from its head register
  always_comb begin
    input_xbar_flit_trav = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      input_xbar_flit_trav = input_xbar_flit_trav |
          (vc_head_flit[vc] & {$bits(flit_t) {alloc_input_grant_q[vc]}});
    end
  end

endmodule
