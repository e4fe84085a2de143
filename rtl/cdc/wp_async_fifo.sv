// Asynchronous Gray-pointer FIFO

module wp_async_fifo #(
    parameter type         data_t       = logic,
    parameter int unsigned DEPTH        = 8,
    parameter int unsigned SYNC_STAGES  = 2,
    parameter int unsigned READ_SLICE_W = 16
) (
    input  logic  push_clk,
    input  logic  push_rst_n,
    input  logic  push_valid,
    output logic  push_ready,
    input  data_t push_data,
    output logic  push_running,
    output logic  push_empty,

    input  logic  pop_clk,
    input  logic  pop_rst_n,
    output logic  pop_valid,
    input  logic  pop_ready,
    output data_t pop_data,
    output logic  pop_running
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam logic [PTR_W-1:0] FULL_MASK = {2'b11, {(PTR_W - 2) {1'b0}}};
  localparam int unsigned DATA_W = $bits(data_t);
  localparam int unsigned READ_SLICES = (DATA_W + READ_SLICE_W - 1) / READ_SLICE_W;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] bits_t;

  if (DEPTH < 2 || DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("wp_async_fifo: DEPTH must be a power of two of at least 2");
  end

  bits_t storage_q[DEPTH];
  logic [1:0] push_phase;
  logic [1:0] pop_phase;
  logic push_clear;
  logic pop_clear;
  ptr_t push_ptr_bin_q;
  ptr_t push_ptr_bin_d;
  ptr_t push_ptr_gray_q;
  ptr_t pop_ptr_gray_push;
  ptr_t pop_ptr_bin_q;
  ptr_t pop_ptr_bin_d;
  ptr_t pop_ptr_gray_q;
  ptr_t push_ptr_gray_pop;
  addr_t pop_addr_q[READ_SLICES];
  bits_t pop_bits;
  logic push_full;
  logic push_fire;
  logic pop_empty;
  logic pop_fire;

  // Reset handshake of each half
  wp_cdc_phase #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_push_phase (
      .clk(push_clk),
      .rst_n(push_rst_n),
      .peer_phase(pop_phase),
      .phase(push_phase),
      .running(push_running),
      .clear_ptr(push_clear)
  );

  wp_cdc_phase #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_pop_phase (
      .clk(pop_clk),
      .rst_n(pop_rst_n),
      .peer_phase(push_phase),
      .phase(pop_phase),
      .running(pop_running),
      .clear_ptr(pop_clear)
  );

  // Push half
  wp_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_pop_ptr_sync (
      .clk(push_clk),
      .rst_n(push_rst_n),
      .data_async(pop_ptr_gray_q),
      .data_sync(pop_ptr_gray_push)
  );

  assign push_full = ((push_ptr_gray_q ^ pop_ptr_gray_push) == FULL_MASK);
  assign push_empty = (push_ptr_gray_q == pop_ptr_gray_push);
  assign push_ready = push_running && !push_full;
  assign push_fire = push_valid && push_ready;
  assign push_ptr_bin_d = push_ptr_bin_q + 1'b1;

  // Crossing pointers are cleared by the handshake, never by the reset. A reset of
  // one half alone must not move a pointer that the other half is still reading.
  always_ff @(posedge push_clk) begin
    if (push_clear) begin
      push_ptr_bin_q  <= '0;
      push_ptr_gray_q <= '0;
    end else if (push_fire) begin
      push_ptr_bin_q  <= push_ptr_bin_d;
      push_ptr_gray_q <= push_ptr_bin_d ^ (push_ptr_bin_d >> 1);
    end
  end

  always_ff @(posedge push_clk) begin
    if (push_fire) begin
      storage_q[push_ptr_bin_q[ADDR_W-1:0]] <= push_data;
    end
  end

  // Pop half
  wp_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_push_ptr_sync (
      .clk(pop_clk),
      .rst_n(pop_rst_n),
      .data_async(push_ptr_gray_q),
      .data_sync(push_ptr_gray_pop)
  );

  assign pop_empty = (pop_ptr_gray_q == push_ptr_gray_pop);
  assign pop_valid = pop_running && !pop_empty;
  assign pop_fire = pop_valid && pop_ready;
  assign pop_ptr_bin_d = pop_ptr_bin_q + 1'b1;

  always_ff @(posedge pop_clk) begin
    if (pop_clear) begin
      pop_ptr_bin_q  <= '0;
      pop_ptr_gray_q <= '0;
    end else if (pop_fire) begin
      pop_ptr_bin_q  <= pop_ptr_bin_d;
      pop_ptr_gray_q <= pop_ptr_bin_d ^ (pop_ptr_bin_d >> 1);
    end
  end

  // Read each slice of the data through its own copy of the read address, so no single flop
  // drives the whole read multiplexer. Each copy counts on its own, so synthesis cannot merge them.
  for (genvar slice = 0; slice < READ_SLICES; slice++) begin : g_read_slice
    localparam int unsigned LSB = slice * READ_SLICE_W;
    localparam int unsigned WIDTH = (DATA_W - LSB < READ_SLICE_W) ? DATA_W - LSB : READ_SLICE_W;

    always_ff @(posedge pop_clk) begin
      if (pop_clear) begin
        pop_addr_q[slice] <= '0;
      end else if (pop_fire) begin
        pop_addr_q[slice] <= pop_addr_q[slice] + 1'b1;
      end
    end

    assign pop_bits[LSB+:WIDTH] = storage_q[pop_addr_q[slice]][LSB+:WIDTH];
  end

  assign pop_data = data_t'(pop_bits);

endmodule
