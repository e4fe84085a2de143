// ASAP7 sequential cells for Verilator

// These replace the PDK models in the netlist harness build. The PDK models clock through
// the delayed signals of $setuphold, which the simulator does not delay, so a flop there
// can take the new value of the flop in front of it at the same edge.

`timescale 1ns / 10ps

// Rising-edge flop
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule

// Rising-edge flop with asynchronous set and reset, inverted output
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  // Set wins over reset as in the PDK cell. Releasing set while reset is still held
  // leaves QN low here, where the PDK cell resets, so that case is reported.
  always_ff @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;

  // Flag set and reset held together
  always @(posedge CLK)
    if (!RESETN && !SETN) $error("%m: set and reset asserted together, not covered by this model");

endmodule

// Clock gate with a latch open while the clock is low
module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_latch;

  always_latch if (!CLK) enable_latch = ENA | SE;

  assign GCLK = CLK & enable_latch;

endmodule
