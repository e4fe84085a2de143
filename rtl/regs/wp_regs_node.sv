// Register block: registers of one node

module wp_regs_node #(
    parameter bit HAS_REGULATORS = 1'b1
) (
    input logic clk_noc,
    input logic rst_noc_n,

    input  logic        write_en,
    input  logic [ 7:0] write_offset,
    input  logic [31:0] write_data,
    input  logic [ 3:0] write_strb,
    input  logic [ 7:0] read_offset,
    output logic [31:0] read_data,

    input wp_pkg::err_event_t ni_regs_err,
    input wp_pkg::ini_stat_t  ni_regs_stat,

    output wp_pkg::ini_cfg_t regs_ini_cfg,
    output logic             regs_err_pending
);

  import wp_pkg::*;

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SUM_W = 48;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam logic [7:0] CLASS_STRIDE = 8'h10;
  localparam logic [7:0] STAT_STRIDE = 8'h20;
  localparam logic [3:0] CLASS_THRESHOLD_RESET = 4'd8;

  // Node register offsets
  localparam logic [7:0] OFFSET_TENANT = 8'h00;
  localparam logic [7:0] OFFSET_CLASS_THRESHOLD = 8'h04;
  localparam logic [7:0] OFFSET_ERR_ADDR_LO = 8'h10;
  localparam logic [7:0] OFFSET_ERR_ADDR_HI = 8'h14;
  localparam logic [7:0] OFFSET_ERR_INFO = 8'h18;
  localparam logic [7:0] OFFSET_ERR_COUNT = 8'h1C;
  localparam logic [7:0] OFFSET_RATE = 8'h20;
  localparam logic [7:0] OFFSET_DEPTH = 8'h24;
  localparam logic [7:0] OFFSET_CTRL = 8'h28;
  localparam logic [7:0] OFFSET_COMPLETED = 8'h40;
  localparam logic [7:0] OFFSET_SUM_LO = 8'h44;
  localparam logic [7:0] OFFSET_SUM_HI = 8'h48;
  localparam logic [7:0] OFFSET_MAX = 8'h4C;
  localparam logic [7:0] OFFSET_STALL = 8'h50;

  // ERR_INFO fields
  localparam int unsigned INFO_KIND_LSB = 12;
  localparam int unsigned INFO_OVERFLOW = 30;
  localparam int unsigned INFO_VALID = 31;

  typedef struct packed {
    logic valid;
    logic overflow;
    logic [ERR_COUNT_W-1:0] count;
    err_kind_e kind;
    logic [ADDR_W-1:0] addr;
    logic [INI_ID_W-1:0] axi_id;
    logic [TENANT_W-1:0] tenant;
  } err_log_t;

  typedef struct packed {
    logic [COUNT_W-1:0] completed;
    logic [SUM_W-1:0] latency_sum;
    logic [LATENCY_W-1:0] latency_max;
    logic [COUNT_W-1:0] stall;
  } class_count_t;

  logic [31:0] write_mask;
  err_event_t err_q;
  ini_stat_t stat_q;
  ini_cfg_t cfg_q;
  err_log_t log_q;
  err_log_t log_d;
  logic log_clear;
  class_count_t [NUM_CLASSES-1:0] count_q;
  class_count_t [NUM_CLASSES-1:0] count_d;
  logic [NUM_CLASSES-1:0] count_clear;

  // New value of a field at bit lsb under the byte strobes
  function automatic logic [31:0] written(logic [31:0] old_field, int unsigned lsb);
    logic [31:0] old_word;
    old_word = old_field << lsb;
    return ((old_word & ~write_mask) | (write_data & write_mask)) >> lsb;
  endfunction

  // Expand the byte strobes
  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      write_mask[b*8+:8] = {8{write_strb[b]}};
    end
  end

  // Register the events, which arrive from across the mesh
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      err_q  <= '0;
      stat_q <= '0;
    end else begin
      err_q  <= ni_regs_err;
      stat_q <= ni_regs_stat;
    end
  end

  // Settings
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      cfg_q <= '0;
      cfg_q.class_threshold <= CLASS_THRESHOLD_RESET;
    end else if (write_en) begin
      if (write_offset == OFFSET_TENANT) begin
        cfg_q.tenant <= TENANT_W'(written(32'(cfg_q.tenant), 0));
      end
      if (write_offset == OFFSET_CLASS_THRESHOLD) begin
        cfg_q.class_threshold <= 4'(written(32'(cfg_q.class_threshold), 0));
      end
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (HAS_REGULATORS && write_offset == OFFSET_RATE + CLASS_STRIDE * 8'(c)) begin
          cfg_q.bucket[c].rate <= RATE_W'(written(32'(cfg_q.bucket[c].rate), 0));
        end
        if (HAS_REGULATORS && write_offset == OFFSET_DEPTH + CLASS_STRIDE * 8'(c)) begin
          cfg_q.bucket[c].depth <= DEPTH_W'(written(32'(cfg_q.bucket[c].depth), 0));
        end
        if (HAS_REGULATORS && write_offset == OFFSET_CTRL + CLASS_STRIDE * 8'(c)) begin
          cfg_q.bucket[c].enable <= 1'(written(32'(cfg_q.bucket[c].enable), 0));
          cfg_q.bucket[c].mode <= reg_mode_e'(1'(written(32'(cfg_q.bucket[c].mode), 1)));
          cfg_q.bucket[c].escalate <= ESCALATE_W'(written(32'(cfg_q.bucket[c].escalate), 16));
        end
      end
    end
  end

  assign regs_ini_cfg = cfg_q;

  // Error log: keep the first event, count every event, clear on a write of ERR_INFO bit 31
  assign log_clear = write_en && write_offset == OFFSET_ERR_INFO && write_strb[3] &&
      write_data[INFO_VALID];

  always_comb begin
    log_d = log_clear ? '0 : log_q;
    if (err_q.valid) begin
      if (!log_d.valid) begin
        log_d.valid  = 1'b1;
        log_d.kind   = err_q.kind;
        log_d.addr   = err_q.addr;
        log_d.axi_id = err_q.axi_id;
        log_d.tenant = err_q.tenant;
      end else begin
        log_d.overflow = 1'b1;
      end
      if (log_d.count != '1) begin
        log_d.count = log_d.count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      log_q <= '0;
    end else if (log_clear || err_q.valid) begin
      log_q <= log_d;
    end
  end

  assign regs_err_pending = log_q.valid;

  // Counters per class, cleared by any write to the class's COMPLETED register
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      count_clear[c] = write_en && write_offset == OFFSET_COMPLETED + STAT_STRIDE * 8'(c);
      count_d[c] = count_clear[c] ? '0 : count_q[c];
      if (stat_q[c].done) begin
        count_d[c].completed   = count_d[c].completed + 1'b1;
        count_d[c].latency_sum = count_d[c].latency_sum + SUM_W'(stat_q[c].latency);
        if (stat_q[c].latency > count_d[c].latency_max) begin
          count_d[c].latency_max = stat_q[c].latency;
        end
      end
      if (stat_q[c].stall) begin
        count_d[c].stall = count_d[c].stall + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_count
    always_ff @(posedge clk_noc or negedge rst_noc_n) begin
      if (!rst_noc_n) begin
        count_q[c] <= '0;
      end else if (count_clear[c] || stat_q[c].done || stat_q[c].stall) begin
        count_q[c] <= count_d[c];
      end
    end
  end

  // Read view
  always_comb begin
    read_data = '0;
    unique case (read_offset)
      OFFSET_TENANT: read_data = 32'(cfg_q.tenant);
      OFFSET_CLASS_THRESHOLD: read_data = 32'(cfg_q.class_threshold);
      OFFSET_ERR_ADDR_LO: read_data = log_q.addr[31:0];
      OFFSET_ERR_ADDR_HI: read_data = 32'(log_q.addr[ADDR_W-1:32]);
      OFFSET_ERR_INFO: begin
        read_data[INI_ID_W-1:0] = log_q.axi_id;
        read_data[8+:TENANT_W] = log_q.tenant;
        read_data[INFO_KIND_LSB+:3] = log_q.kind;
        read_data[INFO_OVERFLOW] = log_q.overflow;
        read_data[INFO_VALID] = log_q.valid;
      end
      OFFSET_ERR_COUNT: read_data = 32'(log_q.count);
      default: begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (HAS_REGULATORS && read_offset == OFFSET_RATE + CLASS_STRIDE * 8'(c)) begin
            read_data = 32'(cfg_q.bucket[c].rate);
          end
          if (HAS_REGULATORS && read_offset == OFFSET_DEPTH + CLASS_STRIDE * 8'(c)) begin
            read_data = 32'(cfg_q.bucket[c].depth);
          end
          if (HAS_REGULATORS && read_offset == OFFSET_CTRL + CLASS_STRIDE * 8'(c)) begin
            read_data[0] = cfg_q.bucket[c].enable;
            read_data[1] = cfg_q.bucket[c].mode;
            read_data[16+:ESCALATE_W] = cfg_q.bucket[c].escalate;
          end
          if (read_offset == OFFSET_COMPLETED + STAT_STRIDE * 8'(c)) begin
            read_data = count_q[c].completed;
          end
          if (read_offset == OFFSET_SUM_LO + STAT_STRIDE * 8'(c)) begin
            read_data = count_q[c].latency_sum[31:0];
          end
          if (read_offset == OFFSET_SUM_HI + STAT_STRIDE * 8'(c)) begin
            read_data = 32'(count_q[c].latency_sum[SUM_W-1:32]);
          end
          if (read_offset == OFFSET_MAX + STAT_STRIDE * 8'(c)) begin
            read_data = 32'(count_q[c].latency_max);
          end
          if (read_offset == OFFSET_STALL + STAT_STRIDE * 8'(c)) begin
            read_data = count_q[c].stall;
          end
        end
      end
    endcase
  end

endmodule
