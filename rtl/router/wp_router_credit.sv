// Router credit counters

module wp_router_credit
  import wp_pkg::*;
#(
    parameter int unsigned HOP_LIMIT = 1
) (
    input  logic                              clk_noc,
    input  logic                              rst_noc_n,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] link_rtr_credit,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_credit_spend_setup,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_input_grant_q,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] credit_alloc_avail_setup,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] rtr_link_credit
);

  localparam logic [CREDIT_W-1:0] MESH_CREDITS = CREDIT_W'(mesh_credits(HOP_LIMIT));
  localparam logic [CREDIT_W-1:0] LOCAL_CREDITS = CREDIT_W'(EJECT_DEPTH);

  logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] credit_count_q;

  // Count a returning credit in the cycle it arrives
  always_comb begin
    for (int unsigned out = 0; out < NUM_PORTS; out++) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        credit_alloc_avail_setup[out][vc] = (credit_count_q[out][vc] != '0) ||
            link_rtr_credit[out][vc];
      end
    end
  end

  // Spend on the registered grant, refill on each returned pulse
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          credit_count_q[out][vc] <= (PORT_W'(out) == PORT_LOCAL) ? LOCAL_CREDITS : MESH_CREDITS;
        end
      end
    end else begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (link_rtr_credit[out][vc] && !alloc_credit_spend_setup[out][vc]) begin
            credit_count_q[out][vc] <= credit_count_q[out][vc] + 1'b1;
          end else if (alloc_credit_spend_setup[out][vc] && !link_rtr_credit[out][vc]) begin
            credit_count_q[out][vc] <= credit_count_q[out][vc] - 1'b1;
          end
        end
      end
    end
  end

  // Return the credit of a slot from the registered grant that frees it
  assign rtr_link_credit = alloc_input_grant_q;

endmodule
