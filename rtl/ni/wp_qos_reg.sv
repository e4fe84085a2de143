// Token-bucket regulators of one initiator

module wp_qos_reg
  import wp_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,

    input bucket_cfg_t [NUM_CLASSES-1:0] regs_reg_cfg,

    // Packet at the head of each class's injection path
    input logic [NUM_CLASSES-1:0]              ni_reg_wait,
    input logic [NUM_CLASSES-1:0]              ni_reg_spend,
    input logic [NUM_CLASSES-1:0][BYTES_W-1:0] ni_reg_bytes,

    output logic [NUM_CLASSES-1:0]                reg_ni_pass,
    output logic [NUM_CLASSES-1:0][URGENCY_W-1:0] reg_ni_urgency
);

  // Balance in 1/16 byte, signed and wide enough for DEPTH plus one refill
  localparam int unsigned FRACTION_W = 4;
  localparam int unsigned BALANCE_W = DEPTH_W + FRACTION_W + 2;
  localparam int unsigned WAIT_W = ESCALATE_W + 1;
  localparam int unsigned MAX_DEBT_BYTES = 128;

  typedef logic signed [BALANCE_W-1:0] balance_t;

  localparam balance_t BalanceFloor = -balance_t'(MAX_DEBT_BYTES << FRACTION_W);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_bucket
    bucket_cfg_t cfg;
    logic soft_mode;

    assign cfg = regs_reg_cfg[c];
    assign soft_mode = (cfg.mode == REG_MODE_SOFT);

    // Settings in 1/16 byte
    balance_t depth;
    balance_t half_depth;
    balance_t rate;
    balance_t cost;

    assign depth = balance_t'({cfg.depth, FRACTION_W'(0)});
    assign half_depth = balance_t'({cfg.depth, (FRACTION_W - 1)'(0)});
    assign rate = balance_t'(cfg.rate);
    assign cost = balance_t'({ni_reg_bytes[c], FRACTION_W'(0)});

    // Balance at the start of this cycle. A bucket fills to the current DEPTH after a network
    // reset and in the first enabled cycle, so DEPTH written together with ENABLE counts.
    logic fill_q;
    balance_t balance_q;
    balance_t balance;

    assign balance = fill_q ? depth : balance_q;

    // Candidates are formed side by side, so the late spend and the DEPTH clip only steer muxes
    balance_t kept;
    balance_t spent;
    logic kept_over;
    logic spent_over;
    logic kept_half;
    logic spent_half;
    logic spent_low;

    assign kept = balance + rate;
    assign spent = balance + rate - cost;
    assign kept_over = (balance + rate - depth) > 0;
    assign spent_over = (balance + rate - cost - depth) > 0;
    assign kept_half = (balance + rate - half_depth) >= 0;
    assign spent_half = (balance + rate - cost - half_depth) >= 0;
    assign spent_low = (balance + rate - cost - BalanceFloor) < 0;

    // Refill and spend, then clip to DEPTH, so a DEPTH of 0 still gives the configured rate
    balance_t balance_next;
    logic half_next;

    always_comb begin
      if (!cfg.enable) begin
        balance_next = depth;
        half_next = 1'b1;
      end else if (ni_reg_spend[c]) begin
        if (spent_over) begin
          balance_next = depth;
          half_next = 1'b1;
        end else if (spent_low) begin
          balance_next = BalanceFloor;
          half_next = 1'b0;
        end else begin
          balance_next = spent;
          half_next = spent_half;
        end
      end else if (kept_over) begin
        balance_next = depth;
        half_next = 1'b1;
      end else begin
        balance_next = kept;
        half_next = kept_half;
      end
    end

    // Count the cycles the head packet waited with a pass, saturating. Cycles held by its own
    // bucket neither count nor restart the count, so a packet that only waited for tokens never
    // escalates.
    logic [WAIT_W-1:0] wait_q;
    logic [WAIT_W-1:0] wait_next;
    logic escalate_next;

    always_comb begin
      wait_next = '0;
      if (ni_reg_wait[c] && !ni_reg_spend[c]) begin
        wait_next = wait_q;
        if (reg_ni_pass[c] && (wait_q != '1)) begin
          wait_next = wait_q + 1'b1;
        end
      end
    end
    assign escalate_next = (cfg.escalate != '0) && (wait_next > WAIT_W'(cfg.escalate));

    // Pass and urgency of the next cycle
    logic nonneg_next;
    logic pass_next;
    logic [URGENCY_W-1:0] urgency_next;

    assign nonneg_next = !balance_next[BALANCE_W-1];
    assign pass_next   = nonneg_next || soft_mode || !cfg.enable;

    always_comb begin
      if (!cfg.enable || (soft_mode && !nonneg_next)) begin
        urgency_next = URGENCY_W'(0);
      end else if (escalate_next && half_next) begin
        urgency_next = URGENCY_W'(3);
      end else if (escalate_next || half_next) begin
        urgency_next = URGENCY_W'(2);
      end else begin
        urgency_next = URGENCY_W'(1);
      end
    end

    // Register the bucket state and the outputs
    logic pass_q;
    logic [URGENCY_W-1:0] urgency_q;

    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        fill_q <= 1'b1;
        balance_q <= '0;
        wait_q <= '0;
        pass_q <= 1'b1;
        urgency_q <= '0;
      end else begin
        fill_q <= !cfg.enable;
        balance_q <= balance_next;
        wait_q <= wait_next;
        pass_q <= pass_next;
        urgency_q <= urgency_next;
      end
    end

    assign reg_ni_pass[c] = pass_q;
    assign reg_ni_urgency[c] = urgency_q;
  end

endmodule
