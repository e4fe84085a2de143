// Subordinate port fence checker

module wp_axi_port_fence_checker #(
    parameter int unsigned AX_W = 1,
    parameter int unsigned W_W = 1,
    parameter int unsigned STRB_W = 1,
    parameter int unsigned R_W = 1,
    parameter int unsigned B_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic fence_request,
    input logic fenced,
    input logic active_q,
    input logic drained,
    input logic read_answer,
    input logic write_answer,

    // Manager side
    input logic mgr_ar_valid,
    input logic mgr_ar_ready,
    input logic mgr_aw_valid,
    input logic mgr_aw_ready,
    input logic mgr_w_valid,
    input logic mgr_w_ready,
    input logic mgr_w_last,
    input logic mgr_r_valid,
    input logic mgr_r_ready,
    input logic [R_W-1:0] mgr_r,
    input logic mgr_r_last,
    input logic mgr_b_valid,
    input logic mgr_b_ready,
    input logic [B_W-1:0] mgr_b,

    // Subordinate side
    input logic sub_ar_valid,
    input logic sub_ar_ready,
    input logic [AX_W-1:0] sub_ar,
    input logic sub_aw_valid,
    input logic sub_aw_ready,
    input logic [AX_W-1:0] sub_aw,
    input logic sub_w_valid,
    input logic sub_w_ready,
    input logic [W_W-1:0] sub_w,
    input logic [STRB_W-1:0] sub_w_strb
);

  localparam int unsigned COUNT_W = 16;

  logic [COUNT_W-1:0] ar_taken_q;
  logic [COUNT_W-1:0] r_returned_q;
  logic [COUNT_W-1:0] aw_taken_q;
  logic [COUNT_W-1:0] b_returned_q;
  logic [COUNT_W-1:0] aw_dropped_q;
  logic [COUNT_W-1:0] w_dropped_q;
  logic [COUNT_W-1:0] b_answered_q;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic mgr_ar_fire;
  logic mgr_aw_fire;
  logic mgr_w_fire;
  logic mgr_r_last_fire;
  logic mgr_b_fire;
  logic ar_shown_q;
  logic aw_shown_q;
  logic w_shown_q;
  logic w_zero_q;
  logic w_expect_zero;

  assign ar_fire = sub_ar_valid && sub_ar_ready;
  assign aw_fire = sub_aw_valid && sub_aw_ready;
  assign w_fire = sub_w_valid && sub_w_ready;
  assign mgr_ar_fire = mgr_ar_valid && mgr_ar_ready;
  assign mgr_aw_fire = mgr_aw_valid && mgr_aw_ready;
  assign mgr_w_fire = mgr_w_valid && mgr_w_ready;
  assign mgr_r_last_fire = mgr_r_valid && mgr_r_ready && mgr_r_last;
  assign mgr_b_fire = mgr_b_valid && mgr_b_ready;

  // Count requests taken from the manager side against the responses sent back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_taken_q   <= '0;
      r_returned_q <= '0;
      aw_taken_q   <= '0;
      b_returned_q <= '0;
      aw_dropped_q <= '0;
      w_dropped_q  <= '0;
      b_answered_q <= '0;
      ar_shown_q   <= 1'b0;
      aw_shown_q   <= 1'b0;
    end else begin
      ar_taken_q   <= ar_taken_q + COUNT_W'(mgr_ar_fire);
      r_returned_q <= r_returned_q + COUNT_W'(mgr_r_last_fire);
      aw_taken_q   <= aw_taken_q + COUNT_W'(mgr_aw_fire);
      b_returned_q <= b_returned_q + COUNT_W'(mgr_b_fire);
      aw_dropped_q <= aw_dropped_q + COUNT_W'(mgr_aw_fire && !sub_aw_valid);
      w_dropped_q  <= w_dropped_q + COUNT_W'(mgr_w_fire && !sub_w_valid && mgr_w_last);
      b_answered_q <= b_answered_q + COUNT_W'(mgr_b_fire && write_answer);
      ar_shown_q   <= sub_ar_valid && !sub_ar_ready;
      aw_shown_q   <= sub_aw_valid && !sub_aw_ready;
    end
  end

  // Expect zero strobes on every beat first presented while fenced
  assign w_expect_zero = w_shown_q ? w_zero_q : fenced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_shown_q <= 1'b0;
      w_zero_q  <= 1'b0;
    end else begin
      w_shown_q <= sub_w_valid && !sub_w_ready;
      w_zero_q  <= w_expect_zero;
    end
  end

  // Subordinate port: valid and payload held until ready
  assert_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_ar_valid && !sub_ar_ready |=> sub_ar_valid && $stable(
      sub_ar
  ))
  else $error("port fence: AR dropped or changed before its handshake");

  assert_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_aw_valid && !sub_aw_ready |=> sub_aw_valid && $stable(
      sub_aw
  ))
  else $error("port fence: AW dropped or changed before its handshake");

  assert_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_w_valid && !sub_w_ready |=> sub_w_valid && $stable(
      sub_w
  ))
  else $error("port fence: W beat dropped or changed before its handshake");

  // Manager side: the answers hold too
  assert_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgr_r_valid && !mgr_r_ready |=> mgr_r_valid && $stable(
      mgr_r
  ))
  else $error("port fence: R beat dropped or changed before its handshake");

  assert_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgr_b_valid && !mgr_b_ready |=> mgr_b_valid && $stable(
      mgr_b
  ))
  else $error("port fence: B dropped or changed before its handshake");

  // Nothing new reaches the subordinate while fenced
  assert_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n) sub_ar_valid && fenced |-> ar_shown_q)
  else $error("port fence: AR first presented while fenced");

  assert_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) sub_w_valid && w_expect_zero |-> sub_w_strb == '0)
  else $error("port fence: W beat with strobes presented while fenced");

  assert_aw_ready_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgr_aw_fire && !sub_aw_valid |-> fenced && !aw_shown_q)
  else $error("port fence: AW dropped while not fenced");

  // One response per request taken, and W bursts counted by WLAST
  assert_r_count :
  assert property (@(posedge clk) disable iff (!rst_n) r_returned_q <= ar_taken_q)
  else $error("port fence: more R bursts than ARs taken");

  assert_b_count :
  assert property (@(posedge clk) disable iff (!rst_n) b_returned_q <= aw_taken_q)
  else $error("port fence: more B responses than AWs taken");

  assert_w_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) w_dropped_q <= aw_dropped_q)
  else $error("port fence: more W bursts dropped than AWs dropped");

  assert_b_answered :
  assert property (@(posedge clk) disable iff (!rst_n) b_answered_q <= w_dropped_q)
  else $error("port fence: B answered before its W burst was dropped");

  assert_exit_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && !fence_request && !drained |=> active_q)
  else $error("port fence: fence ended with answers or bursts outstanding");

  assert_answers_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (read_answer || write_answer) |-> active_q)
  else $error("port fence: answer sent while not fenced");

endmodule
