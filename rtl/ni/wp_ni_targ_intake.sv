// Target request intake of one traffic class

module wp_ni_targ_intake
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = 4
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic answer_mode,
    input logic flush_issued,

    // Request flit stream
    input  logic  node_ni_req_valid,
    input  flit_t node_ni_req_flit,
    output logic  ni_node_req_ready,

    // Command queue: reads and writes answered without data, and whether its head is answered
    output logic cmd_valid,
    output req_t cmd_req,
    output logic cmd_answer,
    input  logic cmd_pop,

    // Oldest complete write waiting for issue
    output logic              slot_valid,
    output req_t              slot_req,
    output logic [SLOT_W-1:0] slot_index,
    input  logic              slot_issue,
    input  logic              slot_release_now,

    // Slot release after the last W beat
    input logic              wgen_release_valid,
    input logic [SLOT_W-1:0] wgen_release_index,

    // Write data read port
    input  logic    [     SLOT_W-1:0] wgen_slot,
    input  window_t                   wgen_flit,
    output logic    [FLIT_DATA_W-1:0] wgen_data,
    output lanes_t                    wgen_strb
);

  typedef enum logic [1:0] {
    INTAKE_HEAD = 2'd0,
    INTAKE_FILL = 2'd1,
    INTAKE_DROP = 2'd2
  } intake_state_e;

  intake_state_e state_q;
  intake_state_e state_d;
  logic [SLOT_W-1:0] write_ptr_q;
  logic [WINDOW_W-1:0] fill_count_q;
  logic [WB_SLOTS-1:0] slot_busy_q;
  logic [WB_SLOTS-1:0] slot_complete_q;
  logic [WB_SLOTS-1:0] slot_issued_q;
  logic [WB_SLOTS-1:0][WB_SLOTS-1:0] slot_blocker_q;
  req_t slot_req_q[WB_SLOTS];
  logic [SIDE_W-1:0] slot_strb_q[WB_SLOTS];
  logic [FLIT_DATA_W-1:0] slot_data_q[WB_SLOTS][MAX_DATA_FLITS];

  head_t head;
  req_t head_req;
  logic flit_fire;
  logic is_head;
  logic is_read;
  logic is_write;
  logic cmd_push;
  logic cmd_push_ready;
  logic slot_take;
  logic [WB_SLOTS-1:0] slot_ready;
  logic [WB_SLOTS-1:0] slot_pick;
  logic [WB_SLOTS-1:0] slot_same_id;
  logic [WB_SLOTS-1:0][SLOT_W-1:0] slot_rank;
  logic [SLOT_W-1:0] pick_index;
  logic unused_fields;

  // Decode the head flit
  assign head = payload_to_head(node_ni_req_flit.payload);
  assign is_head = (state_q == INTAKE_HEAD);
  assign is_read = (head.mtype == MSG_RD_REQ);
  assign is_write = (head.mtype == MSG_WR_REQ);

  always_comb begin
    head_req.rsp.write = is_write;
    head_req.rsp.src = head.src;
    head_req.rsp.axi_id = head.axi_id;
    head_req.rsp.tag = head.tag;
    head_req.rsp.urgency = head.urgency;
    head_req.rsp.data_flits = is_write ? '0 :
        chunk_flits(chunk_addr_t'(head.addr), head.len, head.size, head.burst);
    head_req.ax.id = {head.src, head.axi_id};
    head_req.ax.addr = head.addr;
    head_req.ax.len = head.len;
    head_req.ax.size = head.size;
    head_req.ax.burst = head.burst;
    head_req.ax.lock = head.lock;
    head_req.ax.cache = head.cache;
    head_req.ax.prot = head.prot;
    head_req.ax.qos = {head.tclass == CLASS_LATENCY, head.qos[2:0]};
  end

  // Accept a head when its queue has room
  always_comb begin
    ni_node_req_ready = 1'b1;
    cmd_push = 1'b0;
    slot_take = 1'b0;
    state_d = state_q;
    if (is_head) begin
      if (is_read || (is_write && answer_mode)) begin
        ni_node_req_ready = cmd_push_ready;
        cmd_push = node_ni_req_valid && cmd_push_ready;
        if (cmd_push && !node_ni_req_flit.tail) state_d = INTAKE_DROP;
      end else if (is_write) begin
        ni_node_req_ready = !slot_busy_q[write_ptr_q];
        slot_take = node_ni_req_valid && !slot_busy_q[write_ptr_q];
        if (slot_take && !node_ni_req_flit.tail) state_d = INTAKE_FILL;
      end else if (node_ni_req_valid && !node_ni_req_flit.tail) begin
        state_d = INTAKE_DROP;
      end
    end else if (node_ni_req_valid && node_ni_req_flit.tail) begin
      state_d = INTAKE_HEAD;
    end
  end

  assign flit_fire = node_ni_req_valid && ni_node_req_ready;

  wp_ni_targ_cmd_queue #(
      .DEPTH(CMD_DEPTH)
  ) u_cmd_queue (
      .clk_noc    (clk_noc),
      .rst_noc_n  (rst_noc_n),
      .answer_mode(answer_mode),
      .push_valid (cmd_push),
      .push_ready (cmd_push_ready),
      .push_req   (head_req),
      .pop_valid  (cmd_valid),
      .pop_req    (cmd_req),
      .pop_answer (cmd_answer),
      .pop_ready  (cmd_pop)
  );

  // Packet state and slot pointers
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      state_q <= INTAKE_HEAD;
      write_ptr_q <= '0;
      fill_count_q <= '0;
    end else if (flit_fire) begin
      state_q <= state_d;
      if (slot_take) begin
        fill_count_q <= '0;
      end else if (state_q == INTAKE_FILL) begin
        fill_count_q <= fill_count_q + 1'b1;
      end
      if ((slot_take && node_ni_req_flit.tail) ||
          (state_q == INTAKE_FILL && node_ni_req_flit.tail)) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  // Slot flags
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      slot_busy_q <= '0;
      slot_complete_q <= '0;
      slot_issued_q <= '0;
      slot_blocker_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WB_SLOTS; slot++) begin
        if (slot_take && write_ptr_q == SLOT_W'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
          slot_complete_q[slot] <= node_ni_req_flit.tail;
          slot_issued_q[slot] <= 1'b0;
          slot_blocker_q[slot] <= slot_same_id;
        end else if (flit_fire && state_q == INTAKE_FILL && node_ni_req_flit.tail &&
                     write_ptr_q == SLOT_W'(slot)) begin
          slot_complete_q[slot] <= 1'b1;
        end
        if (slot_issue && pick_index == SLOT_W'(slot)) begin
          slot_issued_q[slot] <= 1'b1;
          if (slot_release_now) slot_busy_q[slot] <= 1'b0;
          for (int unsigned other = 0; other < WB_SLOTS; other++) begin
            if (!(slot_take && write_ptr_q == SLOT_W'(other))) slot_blocker_q[other][slot] <= 1'b0;
          end
        end
        if (wgen_release_valid && wgen_release_index == SLOT_W'(slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
        if (flush_issued && slot_issued_q[slot]) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk_noc) begin
    for (int unsigned slot = 0; slot < WB_SLOTS; slot++) begin
      if (slot_take && write_ptr_q == SLOT_W'(slot)) begin
        slot_req_q[slot]  <= head_req;
        slot_strb_q[slot] <= head.side;
      end
      for (int unsigned flit = 0; flit < MAX_DATA_FLITS; flit++) begin
        if (flit_fire && state_q == INTAKE_FILL && write_ptr_q == SLOT_W'(slot) &&
            fill_count_q == WINDOW_W'(flit)) begin
          slot_data_q[slot][flit] <= node_ni_req_flit.payload;
        end
      end
    end
  end

  // Hold a write behind every older unissued write of its AXI ID
  always_comb begin
    for (int unsigned slot = 0; slot < WB_SLOTS; slot++) begin
      slot_same_id[slot] = slot_busy_q[slot] && !slot_issued_q[slot] &&
          !(slot_issue && pick_index == SLOT_W'(slot)) &&
          (slot_req_q[slot].ax.id == head_req.ax.id);
      slot_ready[slot] = slot_busy_q[slot] && slot_complete_q[slot] && !slot_issued_q[slot] &&
          (slot_blocker_q[slot] == '0);
      slot_rank[slot] = SLOT_W'(slot) - write_ptr_q;
    end
  end

  // Issue the most urgent complete write, oldest among equals
  always_comb begin
    pick_index = '0;
    for (int unsigned slot = 0; slot < WB_SLOTS; slot++) begin
      slot_pick[slot] = slot_ready[slot];
      for (int unsigned other = 0; other < WB_SLOTS; other++) begin
        if (other != slot && slot_ready[other] &&
            ((slot_req_q[other].rsp.urgency > slot_req_q[slot].rsp.urgency) ||
             ((slot_req_q[other].rsp.urgency == slot_req_q[slot].rsp.urgency) &&
              (slot_rank[other] < slot_rank[slot])))) begin
          slot_pick[slot] = 1'b0;
        end
      end
      if (slot_pick[slot]) pick_index = pick_index | SLOT_W'(slot);
    end
  end

  assign slot_valid = (slot_ready != '0);
  assign slot_req = slot_req_q[pick_index];
  assign slot_index = pick_index;

  assign unused_fields = ^{node_ni_req_flit.vc, node_ni_req_flit.head, head};

  // W beat read port
  assign wgen_data = slot_data_q[wgen_slot][wgen_flit];
  assign wgen_strb = side_strb(slot_strb_q[wgen_slot], int'(wgen_flit));

endmodule
