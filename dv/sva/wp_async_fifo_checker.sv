// Asynchronous FIFO checker

module wp_async_fifo_checker #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned PTR_W  = 4
) (
    input logic push_clk,
    input logic push_rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic push_running,
    input logic push_clear,
    input logic [1:0] push_phase,
    input logic [PTR_W-1:0] push_ptr_bin_q,
    input logic [PTR_W-1:0] push_ptr_gray_q,
    input logic [PTR_W-1:0] pop_ptr_gray_push,

    input logic pop_clk,
    input logic pop_rst_n,
    input logic pop_valid,
    input logic pop_ready,
    input data_t pop_data,
    input logic pop_running,
    input logic pop_clear,
    input logic [1:0] pop_phase,
    input logic [PTR_W-1:0] pop_ptr_bin_q,
    input logic [PTR_W-1:0] pop_ptr_gray_q,
    input logic [PTR_W-1:0] push_ptr_gray_pop
);

  localparam logic [1:0] PHASE_ISOLATE = 2'b00;
  localparam logic [1:0] PHASE_CLEAR = 2'b01;
  localparam logic [1:0] PHASE_SETTLE = 2'b11;
  localparam logic [1:0] PHASE_RUN = 2'b10;

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [PTR_W-1:0] bin_to_gray(logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic bit legal_step(logic [1:0] from, logic [1:0] to);
    return (from == to) || (from == PHASE_ISOLATE && to == PHASE_CLEAR) ||
        (from == PHASE_CLEAR && to == PHASE_SETTLE) || (from == PHASE_SETTLE && to == PHASE_RUN) ||
        (from == PHASE_SETTLE && to == PHASE_CLEAR) || (from == PHASE_RUN && to == PHASE_ISOLATE);
  endfunction

  logic [PTR_W-1:0] push_used;
  logic [PTR_W-1:0] pop_used;

  assign push_used = push_ptr_bin_q - gray_to_bin(pop_ptr_gray_push);
  assign pop_used  = gray_to_bin(push_ptr_gray_pop) - pop_ptr_bin_q;

  // Push half
  push_ready_runs :
  assert property (@(posedge push_clk) disable iff (!push_rst_n) push_ready |-> push_running);

  push_gray_matches :
  assert property (@(posedge push_clk) disable iff (!push_rst_n)
      push_running |-> push_ptr_gray_q == bin_to_gray(
      push_ptr_bin_q
  ));

  push_gray_one_bit :
  assert property (@(posedge push_clk) disable iff (!push_rst_n) push_running && $past(
      push_running
  ) |-> $countones(
      push_ptr_gray_q ^ $past(push_ptr_gray_q)
  ) <= 1);

  push_not_overfilled :
  assert property (@(posedge push_clk) disable iff (!push_rst_n)
      push_running |-> push_used <= PTR_W'(DEPTH));

  push_cleared_while_blocked :
  assert property (@(posedge push_clk) disable iff (!push_rst_n)
      push_phase inside {PHASE_CLEAR, PHASE_SETTLE} |-> push_ptr_bin_q == '0 && push_ptr_gray_q == '0);

  push_phase_steps :
  assert property (@(posedge push_clk) disable iff (!push_rst_n) legal_step(
      $past(push_phase), push_phase
  ));

  push_no_fire_in_clear :
  assert property (@(posedge push_clk) disable iff (!push_rst_n)
      push_clear |-> !(push_valid && push_ready));

  // Pop half
  pop_valid_runs :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n) pop_valid |-> pop_running);

  pop_gray_matches :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n)
      pop_running |-> pop_ptr_gray_q == bin_to_gray(
      pop_ptr_bin_q
  ));

  pop_gray_one_bit :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n) pop_running && $past(
      pop_running
  ) |-> $countones(
      pop_ptr_gray_q ^ $past(pop_ptr_gray_q)
  ) <= 1);

  pop_not_overfilled :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n)
      pop_running |-> pop_used <= PTR_W'(DEPTH));

  pop_cleared_while_blocked :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n)
      pop_phase inside {PHASE_CLEAR, PHASE_SETTLE} |-> pop_ptr_bin_q == '0 && pop_ptr_gray_q == '0);

  pop_phase_steps :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n) legal_step(
      $past(pop_phase), pop_phase
  ));

  pop_output_held :
  assert property (@(posedge pop_clk) disable iff (!pop_rst_n)
      pop_valid && !pop_ready |=> (pop_valid && $stable(
      pop_data
  )) || !pop_running);

  // Handshake coverage
  push_resumes :
  cover property (@(posedge push_clk) disable iff (!push_rst_n)
      push_phase == PHASE_SETTLE ##1 push_phase == PHASE_RUN);

  pop_restarts :
  cover property (@(posedge pop_clk) disable iff (!pop_rst_n)
      pop_phase == PHASE_SETTLE ##1 pop_phase == PHASE_CLEAR);

endmodule
