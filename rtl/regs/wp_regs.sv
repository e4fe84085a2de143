// APB4 register block

module wp_regs #(
    parameter  int unsigned         MESH_X         = 6,
    parameter  int unsigned         MESH_Y         = 6,
    parameter  wp_pkg::node_table_t NODE_TABLE     = wp_pkg::default_node_table(MESH_X, MESH_Y, 0),
    parameter  int unsigned         HOP_LIMIT      = 4,
    parameter  bit                  HAS_REGULATORS = 1'b1,
    parameter  bit                  HAS_CDC        = 1'b1,
    localparam int unsigned         NUM_NODES      = MESH_X * MESH_Y
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input  wp_axi_pkg::apb_req_t apb_regs_req,
    output wp_axi_pkg::apb_rsp_t regs_apb_rsp,

    output wp_pkg::fw_cfg_t                  regs_fw_cfg,
    output logic                             regs_fw_written,
    output wp_pkg::rtr_cfg_t                 regs_rtr_cfg,
    output wp_pkg::ini_cfg_t [NUM_NODES-1:0] regs_ini_cfg,
    output wp_pkg::tgt_cfg_t                 regs_tgt_cfg,
    output logic             [NUM_NODES-1:0] regs_tgt_fence_clear,

    input logic               [NUM_NODES-1:0] ni_regs_drain_busy,
    input wp_pkg::err_event_t [NUM_NODES-1:0] ni_regs_err,
    input wp_pkg::ini_stat_t  [NUM_NODES-1:0] ni_regs_stat,
    input logic               [NUM_NODES-1:0] tgt_regs_fenced,

    output logic irq_error
);

  import wp_pkg::*;

  localparam int unsigned DATA_W = wp_axi_pkg::APB_DATA_W;
  localparam int unsigned VECTOR_W = 64;
  localparam int unsigned NODE_INDEX_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;

  typedef logic [15:0] offset_t;
  typedef logic [DATA_W-1:0] word_t;

  // Global register offsets
  localparam offset_t OFFSET_ID = 16'h0000;
  localparam offset_t OFFSET_BUILD = 16'h0004;
  localparam offset_t OFFSET_FW_CTRL = 16'h0008;
  localparam offset_t OFFSET_AGING = 16'h000C;
  localparam offset_t OFFSET_STALL_LIMIT = 16'h0010;
  localparam offset_t OFFSET_IRQ_ENABLE = 16'h0014;
  localparam offset_t OFFSET_DRAIN_LO = 16'h0020;
  localparam offset_t OFFSET_DRAIN_HI = 16'h0024;
  localparam offset_t OFFSET_ERR_PENDING_LO = 16'h0028;
  localparam offset_t OFFSET_ERR_PENDING_HI = 16'h002C;
  localparam offset_t OFFSET_FENCED_LO = 16'h0030;
  localparam offset_t OFFSET_FENCED_HI = 16'h0034;
  localparam offset_t OFFSET_REGION = 16'h0100;
  localparam offset_t OFFSET_NODE = 16'h1000;

  // Reset values
  localparam word_t ID_VALUE = 32'h5750_0100;
  localparam logic [AGING_W-1:0] AGING_LATENCY_RESET = AGING_W'(32);
  localparam logic [AGING_W-1:0] AGING_BULK_RESET = AGING_W'(128);
  localparam logic [STALL_LIMIT_W-1:0] STALL_LIMIT_RESET = STALL_LIMIT_W'(4096);

  localparam word_t BUILD_VALUE = {
    21'b0, HAS_CDC, HAS_REGULATORS, 3'(HOP_LIMIT), 3'(MESH_Y), 3'(MESH_X)
  };

  typedef struct packed {
    logic fence;
    logic error_log;
  } irq_enable_t;

  logic rst_regs_n;
  wp_axi_pkg::apb_req_t apb;
  logic [31:0] write_mask;
  logic unused_pprot;
  logic pready_q;
  word_t read_data_q;
  word_t read_data_d;
  logic slverr_q;
  logic slverr_d;
  logic write_en;
  logic region_sel;
  logic [3:0] region_index;
  fw_region_t read_region;
  logic [1:0] region_reg;
  logic node_sel;
  logic [7:0] node_index;
  logic [7:0] node_offset;
  logic node_listed;
  fw_cfg_t fw_cfg_q;
  rtr_cfg_t rtr_cfg_q;
  tgt_cfg_t tgt_cfg_q;
  irq_enable_t irq_enable_q;
  logic fw_written_q;
  logic [NUM_NODES-1:0] drain_q;
  logic [NUM_NODES-1:0] fenced_in_q;
  logic [NUM_NODES-1:0] fenced_prev_q;
  logic [NUM_NODES-1:0] fenced_q;
  logic [NUM_NODES-1:0] fenced_clear;
  logic [NUM_NODES-1:0] fence_clear_q;
  logic [NUM_NODES-1:0] fence_clear_late_q;
  logic [NUM_NODES-1:0] fenced_rise;
  logic [NUM_NODES-1:0] err_pending;
  logic irq_q;
  word_t node_read_data[NUM_NODES];
  logic [VECTOR_W-1:0] drain_vector;
  logic [VECTOR_W-1:0] pending_vector;
  logic [VECTOR_W-1:0] fenced_vector;
  logic [VECTOR_W-1:0] fenced_write;

  // Release the register block from a stage of its own
  wp_rst_stage u_rst_stage (
      .clk        (clk_noc),
      .rst_async_n(rst_noc_n),
      .rst_stage_n(rst_regs_n)
  );

  // New value of a field at bit lsb under the byte strobes
  function automatic logic [31:0] written(logic [31:0] old_field, int unsigned lsb);
    logic [31:0] old_word;
    old_word = old_field << lsb;
    return ((old_word & ~write_mask) | (apb_regs_req.pwdata & write_mask)) >> lsb;
  endfunction

  function automatic bit node_offset_listed(logic [7:0] offset);
    return offset inside {8'h00, 8'h04, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h20, 8'h24, 8'h28,
                          8'h30, 8'h34, 8'h38, 8'h40, 8'h44, 8'h48, 8'h4C, 8'h50, 8'h60,
                          8'h64, 8'h68, 8'h6C, 8'h70};
  endfunction

  assign apb = apb_regs_req;
  assign unused_pprot = ^apb.pprot;

  // Expand the byte strobes
  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      write_mask[b*8+:8] = {8{apb.pstrb[b]}};
    end
  end

  // Decode the address
  assign region_sel = (apb.paddr[15:8] == OFFSET_REGION[15:8]) && (apb.paddr[1:0] == 2'b00);
  assign region_index = apb.paddr[7:4];
  assign read_region = fw_cfg_q.region[region_index];
  assign region_reg = apb.paddr[3:2];
  assign node_index = apb.paddr[15:8] - OFFSET_NODE[15:8];
  assign node_offset = apb.paddr[7:0];
  assign node_sel = (apb.paddr >= OFFSET_NODE) && (32'(node_index) < NUM_NODES);
  assign node_listed = node_sel && node_offset_listed(node_offset);

  // Accept a write in the access phase, which never waits
  assign write_en = apb.psel && apb.penable && apb.pwrite && pready_q;

  // Global settings
  always_ff @(posedge clk_noc or negedge rst_regs_n) begin
    if (!rst_regs_n) begin
      fw_cfg_q <= '0;
      fw_cfg_q.enable <= 1'b1;
      rtr_cfg_q.aging_threshold[CLASS_LATENCY] <= AGING_LATENCY_RESET;
      rtr_cfg_q.aging_threshold[CLASS_BULK] <= AGING_BULK_RESET;
      tgt_cfg_q.stall_limit <= STALL_LIMIT_RESET;
      irq_enable_q <= '1;
    end else if (write_en) begin
      unique case (apb.paddr)
        OFFSET_FW_CTRL: begin
          fw_cfg_q.enable <= 1'(written(32'(fw_cfg_q.enable), 0));
        end
        OFFSET_AGING: begin
          rtr_cfg_q.aging_threshold[CLASS_LATENCY] <= AGING_W'(written(
              32'(rtr_cfg_q.aging_threshold[CLASS_LATENCY]), 0
          ));
          rtr_cfg_q.aging_threshold[CLASS_BULK] <= AGING_W'(written(
              32'(rtr_cfg_q.aging_threshold[CLASS_BULK]), 16
          ));
        end
        OFFSET_STALL_LIMIT: begin
          tgt_cfg_q.stall_limit <= STALL_LIMIT_W'(written(32'(tgt_cfg_q.stall_limit), 0));
        end
        OFFSET_IRQ_ENABLE: begin
          irq_enable_q.error_log <= 1'(written(32'(irq_enable_q.error_log), 0));
          irq_enable_q.fence <= 1'(written(32'(irq_enable_q.fence), 1));
        end
        default: begin
          if (region_sel) begin
            unique case (region_reg)
              2'd0: begin
                fw_cfg_q.region[region_index].base <=
                    PAGE_W'(written(32'(fw_cfg_q.region[region_index].base), 0));
              end
              2'd1: begin
                fw_cfg_q.region[region_index].limit <=
                    PAGE_W'(written(32'(fw_cfg_q.region[region_index].limit), 0));
              end
              2'd2: begin
                fw_cfg_q.region[region_index].enable <=
                    1'(written(32'(fw_cfg_q.region[region_index].enable), 0));
              end
              default: begin
                fw_cfg_q.region[region_index].read_mask <= NUM_TENANTS'(written(
                    32'(fw_cfg_q.region[region_index].read_mask), 0
                ));
                fw_cfg_q.region[region_index].write_mask <= NUM_TENANTS'(written(
                    32'(fw_cfg_q.region[region_index].write_mask), 8
                ));
              end
            endcase
          end
        end
      endcase
    end
  end

  // Pulse on every firewall write
  always_ff @(posedge clk_noc or negedge rst_regs_n) begin
    if (!rst_regs_n) begin
      fw_written_q <= 1'b0;
    end else begin
      fw_written_q <= write_en && (apb.paddr == OFFSET_FW_CTRL || region_sel);
    end
  end

  assign regs_fw_cfg = fw_cfg_q;
  assign regs_fw_written = fw_written_q;
  assign regs_rtr_cfg = rtr_cfg_q;
  assign regs_tgt_cfg = tgt_cfg_q;

  // Node blocks
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_node
    if (kind_has_initiator(NODE_TABLE[n])) begin : g_initiator
      wp_regs_node #(
          .HAS_REGULATORS(HAS_REGULATORS)
      ) u_node (
          .clk_noc(clk_noc),
          .rst_noc_n(rst_regs_n),
          .write_en(write_en && node_sel && node_index == 8'(n)),
          .write_offset(node_offset),
          .write_data(apb.pwdata),
          .write_strb(apb.pstrb),
          .read_offset(node_offset),
          .read_data(node_read_data[n]),
          .ni_regs_err(ni_regs_err[n]),
          .ni_regs_stat(ni_regs_stat[n]),
          .regs_ini_cfg(regs_ini_cfg[n]),
          .regs_err_pending(err_pending[n])
      );
    end else begin : g_none
      logic unused_inputs;

      assign node_read_data[n] = '0;
      assign regs_ini_cfg[n] = '0;
      assign err_pending[n] = 1'b0;
      assign unused_inputs = ^{ni_regs_err[n], ni_regs_stat[n]};
    end
  end

  // Status inputs, registered because they arrive from across the mesh
  always_ff @(posedge clk_noc or negedge rst_regs_n) begin
    if (!rst_regs_n) begin
      drain_q <= '0;
      fenced_in_q <= '0;
      fenced_prev_q <= '0;
    end else begin
      drain_q <= ni_regs_drain_busy;
      fenced_in_q <= tgt_regs_fenced;
      fenced_prev_q <= fenced_in_q;
    end
  end

  // Fence status is set when a target becomes fenced, so a fence that outlives its
  // clear by a few cycles does not set the bit again
  assign fenced_write = {
    (write_en && apb.paddr == OFFSET_FENCED_HI) ? apb.pwdata & write_mask : 32'b0,
    (write_en && apb.paddr == OFFSET_FENCED_LO) ? apb.pwdata & write_mask : 32'b0
  };

  always_comb begin
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      fenced_clear[n] = fenced_write[n] && kind_has_target(NODE_TABLE[n]);
    end
  end

  // A clear reaches the target one cycle after its write, and a fence reaches the rise detect
  // two cycles after the target sets it. Drop a rise seen within two cycles of a clear write,
  // because the clear has already ended that fence in the target.
  assign fenced_rise = fenced_in_q & ~fenced_prev_q &
      ~(fenced_clear | fence_clear_q | fence_clear_late_q);

  always_ff @(posedge clk_noc or negedge rst_regs_n) begin
    if (!rst_regs_n) begin
      fenced_q <= '0;
      fence_clear_q <= '0;
      fence_clear_late_q <= '0;
    end else begin
      fenced_q <= (fenced_q & ~fenced_clear) | fenced_rise;
      fence_clear_q <= fenced_clear;
      fence_clear_late_q <= fence_clear_q;
    end
  end

  assign regs_tgt_fence_clear = fence_clear_q;

  // Interrupt
  always_ff @(posedge clk_noc or negedge rst_regs_n) begin
    if (!rst_regs_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (irq_enable_q.error_log && (|err_pending)) || (irq_enable_q.fence && (|fenced_q));
    end
  end

  assign irq_error = irq_q;

  // Read data, decoded in the setup phase and registered for the access phase
  assign drain_vector = VECTOR_W'(drain_q);
  assign pending_vector = VECTOR_W'(err_pending);
  assign fenced_vector = VECTOR_W'(fenced_q);

  always_comb begin
    read_data_d = '0;
    slverr_d = 1'b0;
    unique case (apb.paddr)
      OFFSET_ID: read_data_d = ID_VALUE;
      OFFSET_BUILD: read_data_d = BUILD_VALUE;
      OFFSET_FW_CTRL: read_data_d = 32'(fw_cfg_q.enable);
      OFFSET_AGING: begin
        read_data_d = {
          6'b0,
          rtr_cfg_q.aging_threshold[CLASS_BULK],
          6'b0,
          rtr_cfg_q.aging_threshold[CLASS_LATENCY]
        };
      end
      OFFSET_STALL_LIMIT: read_data_d = 32'(tgt_cfg_q.stall_limit);
      OFFSET_IRQ_ENABLE: read_data_d = 32'(irq_enable_q);
      OFFSET_DRAIN_LO: read_data_d = drain_vector[31:0];
      OFFSET_DRAIN_HI: read_data_d = drain_vector[63:32];
      OFFSET_ERR_PENDING_LO: read_data_d = pending_vector[31:0];
      OFFSET_ERR_PENDING_HI: read_data_d = pending_vector[63:32];
      OFFSET_FENCED_LO: read_data_d = fenced_vector[31:0];
      OFFSET_FENCED_HI: read_data_d = fenced_vector[63:32];
      default: begin
        if (region_sel) begin
          unique case (region_reg)
            2'd0: read_data_d = 32'(read_region.base);
            2'd1: read_data_d = 32'(read_region.limit);
            2'd2: read_data_d = 32'(read_region.enable);
            default: read_data_d = {16'b0, read_region.write_mask, read_region.read_mask};
          endcase
        end else if (node_listed) begin
          read_data_d = node_read_data[node_index[NODE_INDEX_W-1:0]];
        end else begin
          slverr_d = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk_noc or negedge rst_regs_n) begin
    if (!rst_regs_n) begin
      pready_q <= 1'b0;
      read_data_q <= '0;
      slverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (apb.psel) begin
        read_data_q <= apb.pwrite ? '0 : read_data_d;
        slverr_q <= slverr_d;
      end
    end
  end

  assign regs_apb_rsp.pready  = pready_q;
  assign regs_apb_rsp.prdata  = read_data_q;
  assign regs_apb_rsp.pslverr = slverr_q;

endmodule
