// Round-robin arbiter

module wp_rr_arbiter #(
    parameter int unsigned NUM_REQ = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] req,
    input  logic               advance,
    output logic [NUM_REQ-1:0] grant
);

  logic [NUM_REQ-1:0] priority_q;
  logic [NUM_REQ-1:0] masked_req;
  logic [NUM_REQ-1:0] masked_grant;
  logic [NUM_REQ-1:0] plain_grant;

  // Pick the first request at or above the pointer, else the first overall
  assign masked_req = req & ~(priority_q - 1'b1);
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req & (~req + 1'b1);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // Move the pointer past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= NUM_REQ'(1);
    end else if (advance && grant != '0) begin
      priority_q <= (NUM_REQ > 1) ? ((grant << 1) | (grant >> (NUM_REQ - 1))) : grant;
    end
  end

endmodule
