// Regulator checker

module wp_qos_reg_checker
  import wp_pkg::*;
#(
    parameter int unsigned BALANCE_W = 26
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input bucket_cfg_t [NUM_CLASSES-1:0] regs_reg_cfg,
    input logic [NUM_CLASSES-1:0] ni_reg_spend,
    input logic [NUM_CLASSES-1:0] reg_ni_pass,
    input logic [NUM_CLASSES-1:0][URGENCY_W-1:0] reg_ni_urgency,
    input logic [NUM_CLASSES-1:0] fill,
    input logic signed [NUM_CLASSES-1:0][BALANCE_W-1:0] balance
);

  localparam logic signed [BALANCE_W-1:0] MinBalance = -BALANCE_W'(128 * 16);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic signed [BALANCE_W-1:0] depth;
    logic signed [BALANCE_W-1:0] depth_q;
    logic limit_q;
    logic enable_q;

    assign depth = BALANCE_W'({regs_reg_cfg[c].depth, 4'd0});

    // Settings of the previous cycle, which set this cycle's pass, urgency and balance clip
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        depth_q  <= '0;
        limit_q  <= 1'b0;
        enable_q <= 1'b0;
      end else begin
        depth_q  <= depth;
        limit_q  <= regs_reg_cfg[c].enable && (regs_reg_cfg[c].mode == REG_MODE_LIMIT);
        enable_q <= regs_reg_cfg[c].enable;
      end
    end

    // Limit mode spends only from a balance of zero or more
    limit_never_negative :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      ni_reg_spend[c] && limit_q |-> !balance[c][BALANCE_W-1]);

    limit_pass_follows_balance :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      limit_q |-> reg_ni_pass[c] == !balance[c][BALANCE_W-1]);

    // Balance stays within the debt floor and the depth it was clipped to
    balance_floor :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) $signed(balance[c]) >= MinBalance);

    balance_depth :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !fill[c] |-> $signed(
        balance[c]
    ) <= depth_q);

    // Outputs known out of reset
    outputs_known :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n) !$isunknown(
        {reg_ni_pass[c], reg_ni_urgency[c]}
    ));

    disabled_urgency :
    assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      !enable_q |-> reg_ni_urgency[c] == '0 && reg_ni_pass[c]);
  end

endmodule
