// FIFO with a registered head

module wp_fifo_head #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 4
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  push_valid,
    output logic  push_ready,
    input  data_t push_data,
    output logic  pop_valid,
    input  logic  pop_ready,
    output data_t pop_data
);

  localparam int unsigned TAIL_DEPTH = DEPTH - 1;
  localparam int unsigned TAIL_COUNT_W = $clog2(TAIL_DEPTH + 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("wp_fifo_head: DEPTH must be at least 2");
  end

  logic head_valid_q;
  data_t head_q;
  logic push;
  logic pop;
  logic head_load;
  logic tail_push_valid;
  logic tail_push_ready_unused;
  logic tail_pop_valid;
  logic tail_pop_ready;
  data_t tail_pop_data;
  logic [TAIL_COUNT_W-1:0] tail_count;

  // Accept while head and tail together hold fewer than DEPTH entries
  assign push_ready = !head_valid_q || (tail_count != TAIL_COUNT_W'(TAIL_DEPTH));
  assign push = push_valid && push_ready;
  assign pop = head_valid_q && pop_ready;

  // Write into the head when it is free or leaves with nothing behind it
  assign head_load = push && (!head_valid_q || (pop && !tail_pop_valid));
  assign tail_push_valid = push && !head_load;
  assign tail_pop_ready = pop;

  wp_fifo #(
      .data_t(data_t),
      .DEPTH (TAIL_DEPTH)
  ) u_tail (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(tail_push_valid),
      .push_ready(tail_push_ready_unused),
      .push_data (push_data),
      .pop_valid (tail_pop_valid),
      .pop_ready (tail_pop_ready),
      .pop_data  (tail_pop_data),
      .count     (tail_count)
  );

  // Refill the head from the tail, or from the push when the tail is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (push || pop) begin
      head_valid_q <= head_load || tail_pop_valid || (head_valid_q && !pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop && tail_pop_valid) begin
      head_q <= tail_pop_data;
    end else if (head_load) begin
      head_q <= push_data;
    end
  end

  assign pop_valid = head_valid_q;
  assign pop_data  = head_q;

endmodule
