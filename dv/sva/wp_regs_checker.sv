// Register block checker

module wp_regs_checker #(
    parameter int unsigned NUM_NODES = 36
) (
    input logic                                 clk_noc,
    input logic                                 rst_noc_n,
    input wp_axi_pkg::apb_req_t                 apb_regs_req,
    input wp_axi_pkg::apb_rsp_t                 regs_apb_rsp,
    input logic                                 regs_fw_written,
    input logic                 [NUM_NODES-1:0] regs_tgt_fence_clear
);

  logic access;
  logic write_access;
  logic fw_address;
  logic fenced_address;

  assign access = apb_regs_req.psel && apb_regs_req.penable;
  assign write_access = access && apb_regs_req.pwrite && regs_apb_rsp.pready;
  assign fw_address = (apb_regs_req.paddr == 16'h0008) || (apb_regs_req.paddr[15:8] == 8'h01);
  assign fenced_address = (apb_regs_req.paddr == 16'h0030) || (apb_regs_req.paddr == 16'h0034);

  // APB4 manager rules
  setup_then_access :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      apb_regs_req.psel && !apb_regs_req.penable |=> apb_regs_req.psel && apb_regs_req.penable);

  address_held :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      access && !regs_apb_rsp.pready |=> $stable(
      apb_regs_req.paddr
  ) && $stable(
      apb_regs_req.pwrite
  ));

  // Subordinate responses
  // Start from the second sampled reset cycle, because random initial state
  // leaves flops unreset until the first edge when reset begins at time zero
  no_ready_in_reset :
  assert property (@(posedge clk_noc) !rst_noc_n ##1 !rst_noc_n |-> !regs_apb_rsp.pready);

  zero_wait_states :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) access && $past(
      rst_noc_n
  ) |-> regs_apb_rsp.pready);

  error_reads_zero :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      access && regs_apb_rsp.pready && regs_apb_rsp.pslverr |-> regs_apb_rsp.prdata == '0);

  // Pulses follow their writes
  fw_written_after_write :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) regs_fw_written |-> $past(
      write_access && fw_address
  ));

  fence_clear_after_write :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n) regs_tgt_fence_clear != '0 |-> $past(
      write_access && fenced_address
  ));

  fence_clear_one_cycle :
  assert property (@(posedge clk_noc) disable iff (!rst_noc_n)
      regs_tgt_fence_clear != '0 |=> (regs_tgt_fence_clear & $past(
      regs_tgt_fence_clear
  )) == '0 || $past(
      write_access && fenced_address
  ));

endmodule
