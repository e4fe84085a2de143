// Router input port

module wp_router_input
  import wp_pkg::*;
#(
    parameter int unsigned MESH_X     = 6,
    parameter int unsigned MESH_Y     = 6,
    parameter int unsigned HOP_LIMIT  = MAX_HOP_LIMIT,
    parameter bit          PLAN_AHEAD = 1'b0
) (
    input  logic                     clk_noc,
    input  logic                     rst_noc_n,
    input  coord_t                   router_x,
    input  coord_t                   router_y,
    input  link_t                    link_input_flit,
    input  logic                     bypass_input_pass_q,
    input  logic                     bypass_input_land_q,
    input  vc_t                      bypass_input_vc_q,
    input  logic                     bypass_input_head_q,
    input  logic                     bypass_input_tail_q,
    input  rtr_plan_t                bypass_input_plan_q,
    input  logic       [NUM_VCS-1:0] alloc_input_grant_q,
    input  logic       [NUM_VCS-1:0] alloc_input_own_setup,
    output rtr_front_t [NUM_VCS-1:0] input_alloc_front_setup,
    output rtr_front_t [NUM_VCS-1:0] input_alloc_ahead,
    output rtr_front_t [NUM_VCS-1:0] input_setup_head_q,
    output flit_t                    input_xbar_flit_trav
);

  localparam int unsigned TAIL_SLOTS = VC_DEPTH - 1;
  localparam int unsigned SLOT_W = $clog2(TAIL_SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(TAIL_SLOTS + 1);
  localparam int unsigned NODE_ENTRIES = 2 ** NODE_W;

  typedef struct packed {
    logic   in_mesh;
    coord_t x;
    coord_t y;
  } place_t;

  typedef place_t [NODE_ENTRIES-1:0] place_table_t;

  typedef struct packed {
    rtr_plan_t plan;
    logic [TIME_W-1:0] inject_time;
    flit_t flit;
  } entry_t;

  // Stored form of an entry, the VC field follows from the buffer index
  typedef struct packed {
    rtr_plan_t plan;
    logic [TIME_W-1:0] inject_time;
    logic head;
    logic tail;
    logic [FLIT_DATA_W-1:0] payload;
  } stored_t;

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

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(TAIL_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic stored_t entry_to_stored(entry_t entry);
    stored_t stored;
    stored.plan = entry.plan;
    stored.inject_time = entry.inject_time;
    stored.head = entry.flit.head;
    stored.tail = entry.flit.tail;
    stored.payload = entry.flit.payload;
    return stored;
  endfunction

  function automatic entry_t stored_to_entry(stored_t stored, vc_t vc);
    entry_t entry;
    entry.plan = stored.plan;
    entry.inject_time = stored.inject_time;
    entry.flit.vc = vc;
    entry.flit.head = stored.head;
    entry.flit.tail = stored.tail;
    entry.flit.payload = stored.payload;
    return entry;
  endfunction

  head_t arrive_head;
  logic arrive_head_unused;
  rtr_plan_t arrive_head_plan;

  // Read only the destination, urgency and injection time of a head
  assign arrive_head = payload_to_head(link_input_flit.flit.payload);
  assign arrive_head_unused = ^arrive_head;

  // Plan an arriving head from the registered bypass decision on a mesh input
  // with bypass, else from the lookahead XY route of its destination

  if (PLAN_AHEAD) begin : gen_plan_ahead
    logic arrive_plan_unused;

    assign arrive_head_plan   = bypass_input_plan_q;
    assign arrive_plan_unused = ^{router_x, router_y};
  end else begin : gen_plan_here
    place_t arrive_place;
    logic   decision_unused;

    assign arrive_place = PLACE_TABLE[arrive_head.dst];

    // Eject a destination outside the mesh at once
    always_comb begin
      arrive_head_plan = xy_plan(router_x, router_y, arrive_place.x, arrive_place.y,
                                 arrive_head.urgency, HOP_LIMIT);
      if (!arrive_place.in_mesh) begin
        arrive_head_plan.route = '0;
        arrive_head_plan.route[PORT_LOCAL] = 1'b1;
        arrive_head_plan.hops = '0;
      end
    end

    assign decision_unused = ^{bypass_input_plan_q, bypass_input_head_q, bypass_input_tail_q};
  end

  flit_t [NUM_VCS-1:0] vc_head_flit;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : gen_vc
    entry_t head_q;
    logic head_valid_q;
    entry_t slot_q[TAIL_SLOTS];
    logic [SLOT_W-1:0] read_ptr_q;
    logic [SLOT_W-1:0] write_ptr_q;
    logic [SLOT_COUNT_W-1:0] slot_count_q;
    rtr_pos_t pop_count_q;
    rtr_plan_t held_plan_q;
    logic [TIME_W-1:0] held_time_q;

    stored_t [VC_DEPTH-1:0] store_write_data;
    stored_t [VC_DEPTH-1:0] store_read_data;
    logic [VC_DEPTH-1:0] store_write_enable;

    entry_t arrive_entry;
    entry_t first_entry;
    entry_t second_entry;
    rtr_front_t front;
    rtr_front_t behind;
    rtr_front_t landing;
    logic seen;
    logic arrive;
    logic pop;
    logic slots_empty;
    logic head_from_arrive;
    logic head_load;
    logic slot_push;
    logic slot_pop;

    // A flit that passes in bypass is seen for its held plan but not written
    assign seen = link_input_flit.valid && (link_input_flit.flit.vc == vc_t'(vc));
    assign arrive = seen && !bypass_input_pass_q;
    assign pop = alloc_input_grant_q[vc];
    assign slots_empty = (slot_count_q == '0);
    assign first_entry = slot_q[read_ptr_q];
    assign second_entry = slot_q[next_slot(read_ptr_q)];

    assign vc_head_flit[vc] = head_q.flit;

    // Build the stored entry, body flits take the held plan and time
    always_comb begin
      arrive_entry.flit = link_input_flit.flit;
      if (link_input_flit.flit.head) begin
        arrive_entry.plan = arrive_head_plan;
        arrive_entry.inject_time = arrive_head.inject_time;
      end else begin
        arrive_entry.plan = held_plan_q;
        arrive_entry.inject_time = held_time_q;
      end
    end

    // Decide where the arriving flit goes and whether the head register refills
    assign head_from_arrive = arrive && (pop ? slots_empty : !head_valid_q);
    assign slot_pop = pop && !slots_empty;
    assign head_load = head_from_arrive || slot_pop;
    assign slot_push = arrive && !head_from_arrive;

    // Keep the plan and time of the open packet for its body flits. A passing
    // head sets them too, because a later body flit can be cut short here.
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        held_plan_q <= '0;
        held_time_q <= '0;
      end else if (seen) begin
        if (link_input_flit.flit.tail) begin
          held_plan_q <= '0;
          held_time_q <= '0;
        end else if (link_input_flit.flit.head) begin
          held_plan_q <= arrive_head_plan;
          held_time_q <= arrive_head.inject_time;
        end
      end
    end

    // Track the head register, the slot pointers and the count of flits read
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        head_valid_q <= 1'b0;
        read_ptr_q   <= '0;
        write_ptr_q  <= '0;
        slot_count_q <= '0;
        pop_count_q  <= '0;
      end else begin
        if (head_load) begin
          head_valid_q <= 1'b1;
        end else if (pop) begin
          head_valid_q <= 1'b0;
        end
        if (slot_pop) begin
          read_ptr_q <= next_slot(read_ptr_q);
        end
        if (slot_push) begin
          write_ptr_q <= next_slot(write_ptr_q);
        end
        if (slot_push && !slot_pop) begin
          slot_count_q <= slot_count_q + 1'b1;
        end else if (slot_pop && !slot_push) begin
          slot_count_q <= slot_count_q - 1'b1;
        end
        if (pop) begin
          pop_count_q <= pop_count_q + 1'b1;
        end
      end
    end

    // Write the head register as entry 0 and the slots behind it
    assign store_write_enable[0] = head_load;
    assign store_write_data[0]   = entry_to_stored(slot_pop ? first_entry : arrive_entry);

    for (genvar slot = 0; slot < TAIL_SLOTS; slot++) begin : gen_slot
      assign store_write_enable[slot+1] = slot_push && (write_ptr_q == SLOT_W'(slot));
      assign store_write_data[slot+1] = entry_to_stored(arrive_entry);
      assign slot_q[slot] = stored_to_entry(store_read_data[slot+1], vc_t'(vc));
    end

    assign head_q = stored_to_entry(store_read_data[0], vc_t'(vc));

    // Store flits, the payload is not reset
    wp_reg_array #(
        .DEPTH(VC_DEPTH),
        .WIDTH($bits(stored_t))
    ) u_store (
        .clk         (clk_noc),
        .write_enable(store_write_enable),
        .write_data  (store_write_data),
        .read_data   (store_read_data)
    );

    // Find the front flit while the granted one is still in the head register,
    // and the flit behind it
    always_comb begin
      front.pos = pop_count_q + rtr_pos_t'(pop);
      behind.pos = front.pos + 1'b1;
      front.time_known = 1'b1;
      behind.time_known = 1'b1;
      if (pop) begin
        front.valid = !slots_empty;
        front.head = first_entry.flit.head;
        front.tail = first_entry.flit.tail;
        front.plan = first_entry.plan;
        front.inject_time = first_entry.inject_time;
        behind.valid = (slot_count_q > SLOT_COUNT_W'(1));
        behind.head = second_entry.flit.head;
        behind.tail = second_entry.flit.tail;
        behind.plan = second_entry.plan;
        behind.inject_time = second_entry.inject_time;
      end else begin
        front.valid = head_valid_q;
        front.head = head_q.flit.head;
        front.tail = head_q.flit.tail;
        front.plan = head_q.plan;
        front.inject_time = head_q.inject_time;
        behind.valid = head_valid_q && !slots_empty;
        behind.head = first_entry.flit.head;
        behind.tail = first_entry.flit.tail;
        behind.plan = first_entry.plan;
        behind.inject_time = first_entry.inject_time;
      end
    end

    assign input_alloc_front_setup[vc] = front;

    // Give the head register on its own, free of the grant multiplexer
    always_comb begin
      input_setup_head_q[vc] = '0;
      input_setup_head_q[vc].valid = head_valid_q;
      input_setup_head_q[vc].head = head_q.flit.head;
      input_setup_head_q[vc].tail = head_q.flit.tail;
      input_setup_head_q[vc].plan = head_q.plan;
    end

    // Describe the flit that the registered decision writes at the end of this
    // cycle. Its time is on the link only late in the cycle, so allocation
    // ranks it as the youngest flit rather than read the link.
    always_comb begin
      landing.valid = PLAN_AHEAD && bypass_input_land_q && (bypass_input_vc_q == vc_t'(vc));
      landing.head = bypass_input_head_q;
      landing.tail = bypass_input_tail_q;
      landing.plan = bypass_input_head_q ? bypass_input_plan_q : held_plan_q;
      landing.pos = '0;
      landing.time_known = 1'b0;
      landing.inject_time = '0;
    end

    // Offer allocation the oldest flit other than this cycle's own candidate
    always_comb begin
      if (alloc_input_own_setup[vc]) begin
        input_alloc_ahead[vc] = behind.valid ? behind : landing;
        input_alloc_ahead[vc].valid = behind.valid || (landing.valid && front.valid);
        input_alloc_ahead[vc].pos = behind.pos;
      end else begin
        input_alloc_ahead[vc] = front.valid ? front : landing;
        input_alloc_ahead[vc].pos = front.pos;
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
