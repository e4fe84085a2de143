// FIFO with a registered head

module wp_fifo_head #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_valid,
    output logic push_ready,
    input data_t push_data,
    output logic pop_valid,
    input logic pop_ready,
    output data_t pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAIL_DEPTH = DEPTH - 1;
  localparam int unsigned TAIL_COUNT_W = $clog2(TAIL_DEPTH + 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("wp_fifo_head: DEPTH must be at least 2");
  end

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic ready_q;
  logic head_valid_q;
  data_t head_q;
  logic push;
  logic pop;
  logic head_load;
  logic tail_push_valid;
  logic unused_tail_push_ready;
  logic tail_pop_valid;
  data_t tail_pop_data;
  logic [TAIL_COUNT_W-1:0] unused_tail_count;

  assign push_ready = ready_q;
  assign pop_valid = head_valid_q;
  assign pop_data = head_q;
  assign count = count_q;
  assign push = push_valid && ready_q;
  assign pop = head_valid_q && pop_ready;

  // Write into the head when it is free or leaves with nothing behind it
  assign head_load = push && (!head_valid_q || (pop && !tail_pop_valid));
  assign tail_push_valid = push && !head_load;

  wp_fifo #(
      .data_t(data_t),
      .DEPTH (TAIL_DEPTH)
  ) u_tail (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(tail_push_valid),
      .push_ready(unused_tail_push_ready),
      .push_data (push_data),
      .pop_valid (tail_pop_valid),
      .pop_ready (pop),
      .pop_data  (tail_pop_data),
      .count     (unused_tail_count)
  );

  // Count head and tail together
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // Keep the ready and the valid in registers of their own, so that both leave the unit from a
  // flop instead of a compare on the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ready_q <= 1'b1;
      head_valid_q <= 1'b0;
    end else if (flush) begin
      count_q <= '0;
      ready_q <= 1'b1;
      head_valid_q <= 1'b0;
    end else begin
      count_q <= count_next;
      ready_q <= (count_next != COUNT_W'(DEPTH));
      head_valid_q <= (count_next != '0);
    end
  end

  // Refill the head from the tail, or from the push when the tail is empty
  always_ff @(posedge clk) begin
    if (pop && tail_pop_valid) begin
      head_q <= tail_pop_data;
    end else if (head_load) begin
      head_q <= push_data;
    end
  end

endmodule
