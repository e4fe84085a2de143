// Link driver buffer

module wp_link_buf #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [WIDTH-1:0] data,
    output logic [WIDTH-1:0] data_buffered
);

  // Behavioural model. The ASAP7 version places one strong buffer per bit.
  assign data_buffered = data;

endmodule
