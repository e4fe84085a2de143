// Reset handshake of one clock-crossing half

module wp_cdc_phase #(
    parameter int unsigned SYNC_STAGES = 2
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] peer_phase,
    output logic [1:0] phase,
    output logic       running,
    output logic       clear_ptr
);

  // The ring is Gray coded, so every synchronous step changes one bit. Only the
  // asynchronous jump from SETTLE to ISOLATE changes two, and the peer filters it.
  typedef enum logic [1:0] {
    PHASE_ISOLATE = 2'b00,
    PHASE_CLEAR   = 2'b01,
    PHASE_SETTLE  = 2'b11,
    PHASE_RUN     = 2'b10
  } phase_e;

  phase_e phase_q;
  phase_e phase_d;
  phase_e peer_sync;
  phase_e peer_prev_q;
  logic [1:0] peer_sync_bits;
  logic peer_stable;
  logic phase_en;

  // Synchronize the peer phase, starting from RUN so nothing advances on a guess
  wp_sync #(
      .WIDTH(2),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(PHASE_RUN)
  ) u_peer_sync (
      .clk(clk),
      .rst_n(rst_n),
      .data_async(peer_phase),
      .data_sync(peer_sync_bits)
  );

  assign peer_sync = phase_e'(peer_sync_bits);

  // Accept a peer phase only when two samples agree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_prev_q <= PHASE_RUN;
    end else begin
      peer_prev_q <= peer_sync;
    end
  end

  assign peer_stable = (peer_sync == peer_prev_q);

  // Step once the peer has reached this phase
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PHASE_ISOLATE: begin
        if (peer_sync inside {PHASE_ISOLATE, PHASE_CLEAR}) phase_d = PHASE_CLEAR;
      end
      PHASE_CLEAR: begin
        if (peer_sync inside {PHASE_CLEAR, PHASE_SETTLE}) phase_d = PHASE_SETTLE;
      end
      PHASE_SETTLE: begin
        if (peer_sync inside {PHASE_SETTLE, PHASE_RUN}) phase_d = PHASE_RUN;
        else if (peer_sync == PHASE_ISOLATE) phase_d = PHASE_CLEAR;
      end
      default: begin
        if (peer_sync inside {PHASE_ISOLATE, PHASE_CLEAR}) phase_d = PHASE_ISOLATE;
      end
    endcase
  end

  assign phase_en = peer_stable && (phase_d != phase_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_ISOLATE;
    end else if (phase_en) begin
      phase_q <= phase_d;
    end
  end

  // Decode the controls of this half
  assign phase = phase_q;
  assign running = (phase_q == PHASE_RUN);
  assign clear_ptr = (phase_q == PHASE_CLEAR) || (phase_en && phase_d == PHASE_CLEAR);

endmodule
