// Tiered round-robin arbiter of the router allocator

module wp_router_prio_arb
  import wp_pkg::*;
#(
    parameter int unsigned NUM_REQ = 4
) (
    input  logic                              clk_noc,
    input  logic                              rst_noc_n,
    input  logic [NUM_REQ-1:0]                req,
    input  logic [NUM_REQ-1:0]                rotation,
    input  logic [NUM_REQ-1:0]                aged,
    input  logic [NUM_REQ-1:0]                latency,
    input  logic [NUM_REQ-1:0][URGENCY_W-1:0] urgency,
    input  logic                              advance,
    output logic [NUM_REQ-1:0]                grant
);

  localparam int unsigned RANK_W = 3 + URGENCY_W;

  logic [NUM_REQ-1:0][RANK_W-1:0] rank;
  logic [NUM_REQ-1:0] tier_req;

  // Rank each request, aged requests ignore class and urgency
  always_comb begin
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      if (aged[index]) begin
        rank[index] = {rotation[index], 1'b1, 1'b0, {URGENCY_W{1'b0}}};
      end else begin
        rank[index] = {rotation[index], 1'b0, latency[index], urgency[index]};
      end
    end
  end

  // Keep the requests that no other request outranks, compared in parallel
  always_comb begin
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      tier_req[index] = req[index];
      for (int unsigned other = 0; other < NUM_REQ; other++) begin
        if (req[other] && (rank[other] > rank[index])) begin
          tier_req[index] = 1'b0;
        end
      end
    end
  end

  // Break ties by round robin
  wp_rr_arbiter #(
      .NUM_REQ(NUM_REQ)
  ) u_round_robin (
      .clk    (clk_noc),
      .rst_n  (rst_noc_n),
      .req    (tier_req),
      .advance(advance),
      .grant  (grant)
  );

endmodule
