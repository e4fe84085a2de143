// ASAP7 link driver buffer

module wp_link_buf #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [WIDTH-1:0] data,
    output logic [WIDTH-1:0] data_buffered
);

  // Drive every bit through a fixed strong buffer. It is written here rather than left to
  // synthesis, which would size the driver for the pins of the block and not for the link wire.
  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : gen_bit
    (* keep *)
    BUFx12f_ASAP7_75t_R u_link_driver (
        .A(data[bit_index]),
        .Y(data_buffered[bit_index])
    );
  end

endmodule
