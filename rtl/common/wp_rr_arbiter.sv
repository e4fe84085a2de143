// Round-robin arbiter

module wp_rr_arbiter
  import wp_pkg::*;
#(
    parameter int unsigned NUM_REQ = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] req,
    input  logic               advance,
    output logic [NUM_REQ-1:0] grant
);

  logic [NUM_REQ-1:0] priority_q;

  if (NUM_REQ > MAX_PICK_REQ) begin : gen_width_check
    $error("wp_rr_arbiter: NUM_REQ exceeds MAX_PICK_REQ");
  end

  // Pick the first request at or above the pointer, else the first overall
  assign grant = NUM_REQ'(round_robin_pick(pick_req_t'(req), pick_req_t'(priority_q)));

  // Move the pointer past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= NUM_REQ'(1);
    end else if (advance && grant != '0) begin
      priority_q <= (NUM_REQ > 1) ? ((grant << 1) | (grant >> (NUM_REQ - 1))) : grant;
    end
  end

endmodule
