// Two-entry FIFO with a fixed head register

module wp_head_fifo #(
    parameter type data_t = logic
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  logic        push_valid,
    output logic        push_ready,
    input  data_t       push_data,
    output logic        pop_valid,
    input  logic        pop_ready,
    output data_t       pop_data,
    output logic  [1:0] count
);

  localparam logic [1:0] Empty = 2'd0;
  localparam logic [1:0] Single = 2'd1;
  localparam logic [1:0] Full = 2'd2;

  data_t head_q;
  data_t spare_q;
  logic [1:0] count_q;
  logic [1:0] count_next;
  logic ready_q;
  logic push;
  logic pop;
  logic head_load;
  logic spare_load;

  assign push_ready = ready_q;
  assign pop_valid = (count_q != Empty);
  assign pop_data = head_q;
  assign count = count_q;
  assign push = push_valid && ready_q;
  assign pop = pop_valid && pop_ready;

  // Steer the push to the head when the head is free or leaving, else to the spare
  assign head_load = (push && ((count_q == Empty) || pop)) || (pop && (count_q == Full));
  assign spare_load = push && !pop && (count_q == Single);

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // Keep the ready in a register of its own, so that it leaves the unit straight from a flop
  // instead of sharing a gate with the load enables of every data bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= Empty;
      ready_q <= 1'b1;
    end else if (flush) begin
      count_q <= Empty;
      ready_q <= 1'b1;
    end else begin
      count_q <= count_next;
      ready_q <= (count_next != Full);
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= (count_q == Full) ? spare_q : push_data;
    end
    if (spare_load) begin
      spare_q <= push_data;
    end
  end

endmodule
