// Outstanding burst tracker by AXI ID

module wp_axi_dwc_tracker #(
    parameter type         info_t = logic,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned ID_W   = wp_axi_pkg::TGT_ID_W
) (
    input logic clk_noc,
    input logic rst_noc_n,

    output logic             alloc_ready,
    input  logic             alloc_valid,
    input  logic  [ID_W-1:0] alloc_id,
    input  info_t            alloc_info,

    input  logic  [ID_W-1:0] lookup_id,
    output logic             lookup_hit,
    output info_t            lookup_info,
    input  logic             update_valid,
    input  info_t            update_info,
    input  logic             release_valid,

    output logic empty
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0][ID_W-1:0] id_q;
  info_t [DEPTH-1:0] info_q;
  // older_q[k][i] is set while entry k was allocated before entry i
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0] free_slot;
  logic [DEPTH-1:0] alloc_slot;
  logic [DEPTH-1:0] id_head;
  logic [DEPTH-1:0] match;
  logic [DEPTH-1:0] head;
  logic alloc;

  // Pick the lowest free entry
  assign free_slot = ~valid_q;
  assign alloc_slot = free_slot & (~free_slot + 1'b1);
  assign alloc_ready = (free_slot != '0);
  assign alloc = alloc_valid && alloc_ready;
  assign empty = (valid_q == '0);

  // Mark the oldest live entry of every ID from the stored IDs alone. The lookup ID arrives
  // late in the cycle, so it only selects among these heads; same-ID bursts complete in order.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      id_head[i] = 1'b1;
      for (int unsigned k = 0; k < DEPTH; k++) begin
        if (valid_q[k] && older_q[k][i] && (id_q[k] == id_q[i])) begin
          id_head[i] = 1'b0;
        end
      end
    end
  end

  // Find the oldest live entry of the looked-up ID
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      match[i] = valid_q[i] && (id_q[i] == lookup_id);
      head[i]  = match[i] && id_head[i];
    end
  end

  always_comb begin
    lookup_info = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (head[i]) begin
        lookup_info = info_q[i];
      end
    end
  end

  assign lookup_hit = (head != '0);

  // Allocate, update and release entries
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      valid_q <= '0;
      id_q <= '0;
      info_q <= '0;
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (alloc && alloc_slot[i]) begin
          valid_q[i] <= 1'b1;
          id_q[i] <= alloc_id;
          info_q[i] <= alloc_info;
          for (int unsigned k = 0; k < DEPTH; k++) begin
            older_q[k][i] <= valid_q[k];
            older_q[i][k] <= 1'b0;
          end
        end else if (head[i]) begin
          if (update_valid) begin
            info_q[i] <= update_info;
          end
          if (release_valid) begin
            valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
