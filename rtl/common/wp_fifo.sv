// Synchronous flop FIFO

module wp_fifo #(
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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  data_t storage_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready = (count_q != COUNT_W'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign pop_data = storage_q[read_ptr_q];
  assign count = count_q;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store data; the payload is not reset
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data;
    end
  end

endmodule
