// Partition firewall check of one chunk

module wp_ni_init_fw
  import wp_pkg::*;
(
    input  fw_cfg_t                fw_cfg,
    input  page_t                  page,
    input  logic    [TENANT_W-1:0] tenant,
    input  logic                   write,
    output logic                   pass
);

  logic [NUM_REGIONS-1:0] region_hit;

  // Match every enabled region that holds the page and admits the tenant
  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_hit[r] = fw_cfg.region[r].enable && (page >= fw_cfg.region[r].base) &&
          (page <= fw_cfg.region[r].limit) &&
          (write ? fw_cfg.region[r].write_mask[tenant] : fw_cfg.region[r].read_mask[tenant]);
    end
  end

  assign pass = !fw_cfg.enable || (|region_hit);

endmodule
