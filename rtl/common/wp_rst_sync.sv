// Reset synchronizer

module wp_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  logic chain_sync;
  logic rst_q;

  // Assert at once, release after the synchronizer stages
  wp_sync #(
      .WIDTH(1),
      .STAGES(STAGES - 1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_async_n),
      .data_async(1'b1),
      .data_sync(chain_sync)
  );

  // Keep the last stage apart from the chain, since it drives reset pins only
  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= chain_sync;
    end
  end

  // Gate with the raw reset so the output is low whenever the input is. This also
  // holds in simulation from random initial state, where a last stage that starts
  // released sees no falling edge until the first clock.
  assign rst_sync_n = rst_q && rst_async_n;

endmodule
