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

  logic [URGENCY_W-1:0][NUM_REQ-1:0] urgency_bit;
  logic [NUM_REQ-1:0] rotation_req;
  logic [NUM_REQ-1:0] aged_req;
  logic [NUM_REQ-1:0] class_req;
  logic [NUM_REQ-1:0] tier_req;

  // Transpose urgency into one request mask per bit
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < URGENCY_W; bit_index++) begin
      for (int unsigned index = 0; index < NUM_REQ; index++) begin
        urgency_bit[bit_index][index] = urgency[index][bit_index];
      end
    end
  end

  assign rotation_req = req & rotation;
  assign aged_req = req & aged;
  assign class_req = ((req & latency) != '0) ? (req & latency) : req;

  // Keep only the best tier, aged requests ignore class and urgency
  always_comb begin
    if (rotation_req != '0) begin
      tier_req = rotation_req;
    end else if (aged_req != '0) begin
      tier_req = aged_req;
    end else begin
      tier_req = class_req;
      for (int bit_index = URGENCY_W - 1; bit_index >= 0; bit_index--) begin
        if ((tier_req & urgency_bit[bit_index]) != '0) begin
          tier_req = tier_req & urgency_bit[bit_index];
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
