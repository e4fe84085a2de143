// Tiered round-robin arbiter of the router allocator

module wp_router_prio_arb
  import wp_pkg::*;
#(
    parameter int unsigned NUM_REQ = 4
) (
    input  logic                            clk_noc,
    input  logic                            rst_noc_n,
    input  logic [NUM_REQ-1:0]              rank_req,
    input  logic [NUM_REQ-1:0]              time_req,
    input  logic                            advance,
    output logic [NUM_REQ-1:0]              grant
);

  logic [NUM_REQ-1:0] priority_q;
  logic [NUM_REQ-1:0] rank_grant;
  logic [NUM_REQ-1:0] time_grant;

  if (NUM_REQ > MAX_PICK_REQ) begin : gen_width_check
    $error("wp_router_prio_arb: NUM_REQ exceeds MAX_PICK_REQ");
  end

  // Skip the time tier when it removes every request. Three or more times
  // spread over more than half the range can each be earlier than another.
  // Both tiers run round robin from the one pointer, so the skip only selects.
  // The allocator removes outranked requests from both masks and the later
  // injections from the time mask.
  assign time_grant = NUM_REQ'(round_robin_pick(pick_req_t'(time_req), pick_req_t'(priority_q)));
  assign rank_grant = NUM_REQ'(round_robin_pick(pick_req_t'(rank_req), pick_req_t'(priority_q)));
  assign grant = (time_req != '0) ? time_grant : rank_grant;

  // Move the pointer past the winner
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      priority_q <= NUM_REQ'(1);
    end else if (advance && (grant != '0)) begin
      priority_q <= {grant[NUM_REQ-2:0], grant[NUM_REQ-1]};
    end
  end

endmodule
