// Response intake into the reorder buffer

module wp_ni_rob_rsp
  import wp_pkg::*;
  import wp_ni_init_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,

    // Response streams, one per class
    input  logic  [NUM_CLASSES-1:0] rsp_valid,
    input  flit_t [NUM_CLASSES-1:0] rsp_flit,
    output logic  [NUM_CLASSES-1:0] rsp_ready,

    // Read responses
    output logic                    codes_valid,
    output slot_t                   codes_slot,
    output logic  [    CODES_W-1:0] codes,
    output logic                    ram_write,
    output logic  [ RAM_ADDR_W-1:0] ram_addr,
    output logic  [FLIT_DATA_W-1:0] ram_data,
    output logic                    fill_valid,
    output slot_t                   fill_slot,

    // Write responses
    output logic          wr_valid,
    output wr_idx_t       wr_entry,
    output logic    [1:0] wr_resp
);

  // Per-stream packet state
  logic [NUM_CLASSES-1:0] in_read_q;
  slot_t slot_q[NUM_CLASSES];
  flit_idx_t flit_q[NUM_CLASSES];

  // Take one flit per cycle, alternating when both streams have one
  logic prefer_q;
  logic [NUM_CLASSES-1:0] grant;
  logic take;
  logic sel;
  flit_t flit;
  head_t head;

  assign grant[0] = rsp_valid[0] && (!rsp_valid[1] || !prefer_q);
  assign grant[1] = rsp_valid[1] && !grant[0];
  assign rsp_ready = grant;
  assign take = |grant;
  assign sel = grant[1];
  assign flit = rsp_flit[sel];
  assign head = payload_to_head(flit.payload);

  // The VC is implied by the stream and most head fields are the initiator's own
  logic unused_head_bits;
  assign unused_head_bits = ^{flit.vc, head.side[SIDE_W-1:CODES_W], head.inject_time,
                              head.data_flits, head.qos, head.prot, head.cache, head.lock,
                              head.burst, head.size, head.len, head.addr, head.axi_id,
                              head.tag[TAG_W-1:SLOT_W], head.tenant, head.urgency, head.tclass,
                              head.src, head.dst};

  // Decode the flit
  logic head_read;
  logic head_write;

  assign head_read = take && flit.head && (head.mtype == MSG_RD_RSP);
  assign head_write = take && flit.head && (head.mtype == MSG_WR_RSP);

  assign codes_valid = head_read;
  assign codes_slot = slot_t'(head.tag);
  assign codes = head.side[CODES_W-1:0];

  assign ram_write = take && !flit.head && in_read_q[sel];
  assign ram_addr = {slot_q[sel], flit_q[sel]};
  assign ram_data = flit.payload;

  assign fill_valid = (ram_write && flit.tail) || (head_read && flit.tail);
  assign fill_slot = flit.head ? slot_t'(head.tag) : slot_q[sel];

  assign wr_valid = head_write;
  assign wr_entry = wr_idx_t'(head.tag);
  assign wr_resp = head.side[1:0];

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      in_read_q <= '0;
      prefer_q  <= 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        slot_q[c] <= '0;
        flit_q[c] <= '0;
      end
    end else if (take) begin
      prefer_q <= !sel;
      if (head_read) begin
        in_read_q[sel] <= !flit.tail;
        slot_q[sel] <= slot_t'(head.tag);
        flit_q[sel] <= '0;
      end else if (!flit.head) begin
        in_read_q[sel] <= in_read_q[sel] && !flit.tail;
        flit_q[sel] <= flit_q[sel] + 1'b1;
      end
    end
  end

endmodule
