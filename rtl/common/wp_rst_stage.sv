// Block reset stage

module wp_rst_stage (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_stage_n
);

  logic stage_q;

  // Assert with the input, release one cycle after it
  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  // Drive the block straight from the flop, so that the recovery and removal of every flop it
  // releases are timed from this flop alone
  assign rst_stage_n = stage_q;

endmodule
