// Registered-head FIFO checker

module wp_fifo_head_checker #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_valid,
    input logic push_ready,
    input logic pop_valid,
    input logic pop_ready,
    input data_t pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic tail_push_valid,
    input logic tail_push_ready,
    input logic tail_pop_valid,
    input logic [$clog2(DEPTH)-1:0] tail_count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // Check occupancy against the handshakes
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  ready_until_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != COUNT_W'(DEPTH)));

  valid_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  count_follows_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0);

  // Check that the tail sits behind the head
  tail_not_overfilled :
  assert property (@(posedge clk) disable iff (!rst_n) tail_push_valid |-> tail_push_ready);

  tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_pop_valid |-> pop_valid);

  count_is_head_and_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == COUNT_W'(pop_valid) + COUNT_W'(tail_count));

  // Check that nothing offered is withdrawn
  head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ));

  ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_ready && !push_valid && !flush |=> push_ready);

  // Cover a full FIFO and a refill from the tail
  fills :
  cover property (@(posedge clk) disable iff (!rst_n) !push_ready);

  refills_from_tail :
  cover property (@(posedge clk) disable iff (!rst_n) pop && tail_pop_valid && push);

endmodule
