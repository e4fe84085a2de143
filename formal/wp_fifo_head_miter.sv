// Registered-head FIFO miter

module wp_fifo_head_miter #(
    parameter int unsigned FORM  = 0,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic pop_ready
);

  // Old forms: wp_fifo with REGISTERED_HEAD, wp_head_fifo, and wp_fifo_head before it had a
  // flush and a count
  localparam int unsigned FORM_FIFO = 0;
  localparam int unsigned FORM_HEAD_FIFO = 1;
  localparam int unsigned FORM_FIFO_HEAD = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] data_t;

  // Wrap a ring position that has gone at most one turn past its size
  function automatic int unsigned wrap(int unsigned position, int unsigned size);
    return (position >= size) ? position - size : position;
  endfunction

  logic started_q = 1'b0;
  logic used_flush;
  logic gate_push_ready;
  logic gate_pop_valid;
  data_t gate_pop_data;
  logic [COUNT_W-1:0] gate_count;
  logic gold_push_ready;
  logic gold_pop_valid;
  data_t gold_pop_data;
  logic [COUNT_W-1:0] gold_count;
  logic [COUNT_W-1:0] occupancy_q;
  logic push;
  logic pop;
  data_t gate_entries[DEPTH];
  data_t gold_entries[DEPTH];

  // Tie the flush low where the old form has none, as its use sites do
  assign used_flush = (FORM == FORM_FIFO_HEAD) ? 1'b0 : flush;
  assign push = push_valid && gate_push_ready;
  assign pop = gate_pop_valid && pop_ready;

  wp_fifo_head #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) gate_i (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (used_flush),
      .push_valid(push_valid),
      .push_ready(gate_push_ready),
      .push_data (push_data),
      .pop_valid (gate_pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (gate_pop_data),
      .count     (gate_count)
  );

  if (FORM == FORM_FIFO) begin : g_fifo
    gold_wp_fifo #(
        .data_t         (data_t),
        .DEPTH          (DEPTH),
        .REGISTERED_HEAD(1'b1)
    ) gold_i (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (used_flush),
        .push_valid(push_valid),
        .push_ready(gold_push_ready),
        .push_data (push_data),
        .pop_valid (gold_pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (gold_pop_data),
        .count     (gold_count)
    );

    // Map the ring onto queue order, and hold the head register to the entry it copies
    always_comb begin
      for (int unsigned position = 0; position < DEPTH; position++) begin
        gold_entries[position] = gold_i.storage_q[wrap(gold_i.read_ptr_q+position, DEPTH)];
      end
    end

    always_comb begin
      assert (gold_i.read_ptr_q < DEPTH);
      assert (gold_i.write_ptr_q < DEPTH);
      assert (wrap(gold_i.read_ptr_q + gold_i.count_q, DEPTH) == gold_i.write_ptr_q);
      if (gold_i.count_q != '0) begin
        assert (gold_i.g_head_reg.head_q == gold_entries[0]);
      end
    end
  end else if (FORM == FORM_HEAD_FIFO) begin : g_head_fifo
    if (DEPTH != 2) begin : g_depth_check
      $error("wp_fifo_head_miter: wp_head_fifo holds two entries");
    end

    gold_wp_head_fifo #(
        .data_t(data_t)
    ) gold_i (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (used_flush),
        .push_valid(push_valid),
        .push_ready(gold_push_ready),
        .push_data (push_data),
        .pop_valid (gold_pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (gold_pop_data),
        .count     (gold_count)
    );

    always_comb begin
      gold_entries[0] = gold_i.head_q;
      gold_entries[1] = gold_i.spare_q;
    end

    always_comb begin
      assert (gold_i.ready_q == (gold_count != 2'd2));
    end
  end else begin : g_fifo_head
    gold_wp_fifo_head #(
        .data_t(data_t),
        .DEPTH (DEPTH)
    ) gold_i (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(gold_push_ready),
        .push_data (push_data),
        .pop_valid (gold_pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (gold_pop_data)
    );

    // Compare the count with the occupancy alone, because this form has no count port
    assign gold_count = occupancy_q;

    always_comb begin
      gold_entries[0] = gold_i.head_q;
      for (int unsigned position = 1; position < DEPTH; position++) begin
        gold_entries[position] =
            gold_i.u_tail.storage_q[wrap(gold_i.u_tail.read_ptr_q+position-1, DEPTH-1)];
      end
    end

    always_comb begin
      assert (gold_i.u_tail.read_ptr_q == gate_i.u_tail.read_ptr_q);
      assert (gold_i.u_tail.write_ptr_q == gate_i.u_tail.write_ptr_q);
      assert (gold_i.u_tail.count_q == gate_i.u_tail.count_q);
      assert (gold_i.head_valid_q == gate_i.head_valid_q);
    end
  end

  // Map the head and the tail ring of the new form onto queue order
  always_comb begin
    gate_entries[0] = gate_i.head_q;
    for (int unsigned position = 1; position < DEPTH; position++) begin
      gate_entries[position] =
          gate_i.u_tail.storage_q[wrap(gate_i.u_tail.read_ptr_q+position-1, DEPTH-1)];
    end
  end

  // Count the entries accepted and not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (used_flush) begin
      occupancy_q <= '0;
    end else if (push && !pop) begin
      occupancy_q <= occupancy_q + 1'b1;
    end else if (pop && !push) begin
      occupancy_q <= occupancy_q - 1'b1;
    end
  end

  // Start from reset. The start flag is the one register with an initial value, because the
  // solver needs a first cycle to assume the reset in.
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Compare the ports in every cycle, and the data wherever the head is valid
  always_comb begin
    assert (gate_push_ready == gold_push_ready);
    assert (gate_pop_valid == gold_pop_valid);
    assert (gate_count == gold_count);
    assert (gate_count == occupancy_q);
    if (gate_pop_valid) begin
      assert (gate_pop_data == gold_pop_data);
    end
  end

  // Cover a full FIFO, a refill from the tail, with a push beside it where the depth allows
  // one, and a flush of a full FIFO
  always_comb begin
    cover (gate_count == COUNT_W'(DEPTH));
    cover (pop && gate_i.tail_pop_valid);
    if (DEPTH > 2) begin
      cover (pop && push && gate_i.tail_pop_valid);
    end
    if (FORM != FORM_FIFO_HEAD) begin
      cover (used_flush && gate_count == COUNT_W'(DEPTH));
    end
  end

  // Hold both forms to the same entries in queue order. These invariants let the induction
  // step close, since the ports alone do not fix the entries behind the head.
  always_comb begin
    assert (gate_i.u_tail.read_ptr_q < DEPTH - 1);
    assert (gate_i.u_tail.write_ptr_q < DEPTH - 1);
    assert (wrap(
        gate_i.u_tail.read_ptr_q + gate_i.u_tail.count_q, DEPTH - 1
    ) == gate_i.u_tail.write_ptr_q);
    assert (gate_i.count_q <= COUNT_W'(DEPTH));
    assert (gate_i.count_q == COUNT_W'(gate_i.head_valid_q) + gate_i.u_tail.count_q);
    assert (gate_i.ready_q == (gate_i.count_q != COUNT_W'(DEPTH)));
    assert (gate_i.head_valid_q == (gate_i.count_q != '0));
    for (int unsigned position = 0; position < DEPTH; position++) begin
      if (position < gate_count) begin
        assert (gate_entries[position] == gold_entries[position]);
      end
    end
  end

endmodule
