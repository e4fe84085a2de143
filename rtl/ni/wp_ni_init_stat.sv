// Completion and stall statistics of one class

module wp_ni_init_stat
  import wp_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,
    input logic [TIME_W-1:0] time_now,

    input logic              read_done,
    input logic [TIME_W-1:0] read_time,
    input logic              write_done,
    input logic [TIME_W-1:0] write_time,
    input logic              stall,

    // Low when a further completion could overflow the queue
    output logic        ready,
    output class_stat_t stat
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Completions wait here because reads and writes can finish in the same cycle
  logic [LATENCY_W-1:0] latency_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] count_q;
  logic [LATENCY_W-1:0] read_latency;
  logic [LATENCY_W-1:0] write_latency;
  logic pop;
  logic [1:0] pushes;
  class_stat_t stat_q;

  assign read_latency = LATENCY_W'(time_now - read_time);
  assign write_latency = LATENCY_W'(time_now - write_time);
  assign pop = (count_q != '0);
  assign pushes = 2'(read_done) + 2'(write_done);
  assign ready = (count_q <= (PTR_W + 1)'(1));

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      stat_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(pushes);
      read_ptr_q <= read_ptr_q + PTR_W'(pop);
      count_q <= count_q + (PTR_W + 1)'(pushes) - (PTR_W + 1)'(pop);
      stat_q.done <= pop;
      stat_q.latency <= pop ? latency_q[read_ptr_q] : '0;
      stat_q.stall <= stall;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (read_done) begin
      latency_q[write_ptr_q] <= read_latency;
    end
    if (write_done) begin
      latency_q[write_ptr_q+PTR_W'(read_done)] <= write_latency;
    end
  end

  assign stat = stat_q;

endmodule
