// Register block testbench

`timescale 1ns / 1ps

module tb_regs #(
    parameter int unsigned MESH_X         = 6,
    parameter int unsigned MESH_Y         = 6,
    parameter int unsigned HOP_LIMIT      = 4,
    parameter bit          HAS_REGULATORS = 1'b1,
    parameter bit          HAS_CDC        = 1'b1
);

  import wp_pkg::*;
  import wp_axi_pkg::*;

  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam node_table_t NODE_TABLE = default_node_table(MESH_X, MESH_Y, 0);

  // Register kinds of the interface specification
  typedef enum int {
    KIND_UNLISTED,
    KIND_RO,
    KIND_RW,
    KIND_W1C,
    KIND_LOG_INFO,
    KIND_COUNTER_CLEAR
  } reg_kind_e;

  typedef struct {
    reg_kind_e   kind;
    logic [31:0] reset_value;
    logic [31:0] rw_mask;
  } reg_desc_t;

  // Clock, reset and device under test
  logic clk_noc = 1'b0;
  logic rst_noc_n = 1'b1;
  apb_req_t apb_req = '0;
  apb_rsp_t apb_rsp;
  fw_cfg_t regs_fw_cfg;
  logic regs_fw_written;
  rtr_cfg_t regs_rtr_cfg;
  ini_cfg_t [NUM_NODES-1:0] regs_ini_cfg;
  tgt_cfg_t regs_tgt_cfg;
  logic [NUM_NODES-1:0] regs_tgt_fence_clear;
  logic [NUM_NODES-1:0] ni_regs_drain_busy = '0;
  err_event_t [NUM_NODES-1:0] ni_regs_err = '0;
  ini_stat_t [NUM_NODES-1:0] ni_regs_stat = '0;
  logic [NUM_NODES-1:0] tgt_regs_fenced = '0;
  logic [NUM_NODES-1:0] fenced_input;
  logic irq_error;

  always #5 clk_noc = ~clk_noc;

  wp_regs #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .NODE_TABLE(NODE_TABLE),
      .HOP_LIMIT(HOP_LIMIT),
      .HAS_REGULATORS(HAS_REGULATORS),
      .HAS_CDC(HAS_CDC)
  ) u_dut (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .apb_regs_req(apb_req),
      .regs_apb_rsp(apb_rsp),
      .regs_fw_cfg(regs_fw_cfg),
      .regs_fw_written(regs_fw_written),
      .regs_rtr_cfg(regs_rtr_cfg),
      .regs_ini_cfg(regs_ini_cfg),
      .regs_tgt_cfg(regs_tgt_cfg),
      .regs_tgt_fence_clear(regs_tgt_fence_clear),
      .ni_regs_drain_busy(ni_regs_drain_busy),
      .ni_regs_err(ni_regs_err),
      .ni_regs_stat(ni_regs_stat),
      .tgt_regs_fenced(fenced_input),
      .irq_error(irq_error)
  );

  int unsigned errors = 0;
  int unsigned case_errors = 0;
  int unsigned fw_written_pulses = 0;
  int unsigned fence_clear_pulses[NUM_NODES];

  always @(posedge clk_noc) begin
    if (regs_fw_written) fw_written_pulses++;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (regs_tgt_fence_clear[n]) fence_clear_pulses[n]++;
    end
  end

  // Fence of a target interface, driven by a trip and ended by the clear pulse, which wins
  // when both come in the same cycle
  bit target_fence_on = 1'b0;
  logic [NUM_NODES-1:0] target_trip = '0;
  logic [NUM_NODES-1:0] target_fenced = '0;

  always @(posedge clk_noc) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      if (regs_tgt_fence_clear[n]) target_fenced[n] <= 1'b0;
      else if (target_trip[n]) target_fenced[n] <= 1'b1;
    end
  end

  assign fenced_input = target_fence_on ? target_fenced : tgt_regs_fenced;

  task automatic report_error(string text);
    errors++;
    case_errors++;
    if (case_errors <= 8) $display("  error at %0t ns: %s", $time, text);
  endtask

  // Reference model, written from the register map of the interface specification
  class regs_model;
    logic [31:0] rw_value[logic [15:0]];
    bit log_valid[NUM_NODES];
    bit log_overflow[NUM_NODES];
    int unsigned log_count[NUM_NODES];
    err_event_t log_first[NUM_NODES];
    longint unsigned completed[NUM_NODES][2];
    longint unsigned latency_sum[NUM_NODES][2];
    longint unsigned latency_max[NUM_NODES][2];
    longint unsigned stall[NUM_NODES][2];
    bit fenced[NUM_NODES];
    logic [NUM_NODES-1:0] drain = '0;

    function void reset();
      rw_value.delete();
      drain = '0;
      for (int n = 0; n < NUM_NODES; n++) begin
        log_valid[n] = 1'b0;
        log_overflow[n] = 1'b0;
        log_count[n] = 0;
        log_first[n] = '0;
        fenced[n] = 1'b0;
        for (int c = 0; c < 2; c++) begin
          completed[n][c] = 0;
          latency_sum[n][c] = 0;
          latency_max[n][c] = 0;
          stall[n][c] = 0;
        end
      end
    endfunction

    function bit has_initiator(int unsigned node);
      return kind_has_initiator(NODE_TABLE[node]);
    endfunction

    // Register map of the interface specification
    function reg_desc_t describe(logic [15:0] addr);
      reg_desc_t desc;
      int unsigned node;
      logic [7:0] offset;
      desc.kind = KIND_UNLISTED;
      desc.reset_value = '0;
      desc.rw_mask = '0;
      if (addr[1:0] != 2'b00) return desc;
      case (addr)
        16'h0000: begin
          desc.kind = KIND_RO;
          desc.reset_value = 32'h5750_0100;
        end
        16'h0004: begin
          desc.kind = KIND_RO;
          desc.reset_value = MESH_X | (MESH_Y << 3) | (HOP_LIMIT << 6) | (HAS_REGULATORS << 9) |
              (HAS_CDC << 10);
        end
        16'h0008: begin
          desc.kind = KIND_RW;
          desc.reset_value = 32'h1;
          desc.rw_mask = 32'h1;
        end
        16'h000C: begin
          desc.kind = KIND_RW;
          desc.reset_value = (128 << 16) | 32;
          desc.rw_mask = 32'h03FF_03FF;
        end
        16'h0010: begin
          desc.kind = KIND_RW;
          desc.reset_value = 4096;
          desc.rw_mask = 32'h000F_FFFF;
        end
        16'h0014: begin
          desc.kind = KIND_RW;
          desc.reset_value = 32'h3;
          desc.rw_mask = 32'h3;
        end
        16'h0020, 16'h0024, 16'h0028, 16'h002C: desc.kind = KIND_RO;
        16'h0030, 16'h0034: desc.kind = KIND_W1C;
        default: begin
          if (addr >= 16'h0100 && addr < 16'h0200) begin
            desc.kind = KIND_RW;
            case (addr[3:2])
              2'd0, 2'd1: desc.rw_mask = 32'h0FFF_FFFF;
              2'd2: desc.rw_mask = 32'h1;
              default: desc.rw_mask = 32'hFFFF;
            endcase
          end else if (addr >= 16'h1000 && (addr - 16'h1000) / 16'h100 < NUM_NODES) begin
            node   = (addr - 16'h1000) / 16'h100;
            offset = addr[7:0];
            case (offset)
              8'h00: begin
                desc.kind = KIND_RW;
                desc.rw_mask = 32'h7;
              end
              8'h04: begin
                desc.kind = KIND_RW;
                desc.rw_mask = 32'hF;
                desc.reset_value = 8;
              end
              8'h10, 8'h14, 8'h1C: desc.kind = KIND_RO;
              8'h18: desc.kind = KIND_LOG_INFO;
              8'h20, 8'h30: begin
                desc.kind = KIND_RW;
                desc.rw_mask = 32'hFFFF;
              end
              8'h24, 8'h34: begin
                desc.kind = KIND_RW;
                desc.rw_mask = 32'hF_FFFF;
              end
              8'h28, 8'h38: begin
                desc.kind = KIND_RW;
                desc.rw_mask = 32'h0FFF_0003;
              end
              8'h40, 8'h60: desc.kind = KIND_COUNTER_CLEAR;
              8'h44, 8'h48, 8'h4C, 8'h50, 8'h64, 8'h68, 8'h6C, 8'h70: desc.kind = KIND_RO;
              default: desc.kind = KIND_UNLISTED;
            endcase
            // Registers of a node without an initiator, and absent regulators, read zero
            if (desc.kind != KIND_UNLISTED) begin
              if (!has_initiator(
                      node
                  ) || (!HAS_REGULATORS && offset >= 8'h20 && offset < 8'h40)) begin
                desc.kind = KIND_RO;
                desc.reset_value = '0;
                desc.rw_mask = '0;
              end
            end
          end
        end
      endcase
      return desc;
    endfunction

    function logic [63:0] node_vector(int unsigned which);
      logic [63:0] vector = '0;
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        case (which)
          0: vector[n] = drain[n];
          1: vector[n] = log_valid[n];
          default: vector[n] = fenced[n];
        endcase
      end
      return vector;
    endfunction

    // Expected read value
    function logic [31:0] expected(logic [15:0] addr);
      reg_desc_t   desc = describe(addr);
      int unsigned node = (addr - 16'h1000) / 16'h100;
      int unsigned class_index = (addr[7:0] >= 8'h60) ? 1 : 0;
      case (desc.kind)
        KIND_UNLISTED: return '0;
        KIND_RW: return rw_value.exists(addr) ? rw_value[addr] : desc.reset_value;
        default: ;
      endcase
      case (addr)
        16'h0020: return node_vector(0) [31:0];
        16'h0024: return node_vector(0) [63:32];
        16'h0028: return node_vector(1) [31:0];
        16'h002C: return node_vector(1) [63:32];
        16'h0030: return node_vector(2) [31:0];
        16'h0034: return node_vector(2) [63:32];
        default:  ;
      endcase
      if (addr < 16'h1000 || !has_initiator(node)) return desc.reset_value;
      case (addr[7:0])
        8'h10: return log_first[node].addr[31:0];
        8'h14: return 32'(log_first[node].addr[39:32]);
        8'h18: begin
          return {
            log_valid[node],
            log_overflow[node],
            15'b0,
            3'(log_first[node].kind),
            1'b0,
            3'(log_first[node].tenant),
            log_first[node].axi_id
          };
        end
        8'h1C: return log_count[node];
        8'h40, 8'h60: return 32'(completed[node][class_index]);
        8'h44, 8'h64: return latency_sum[node][class_index][31:0];
        8'h48, 8'h68: return 32'(latency_sum[node][class_index][47:32]);
        8'h4C, 8'h6C: return 32'(latency_max[node][class_index]);
        8'h50, 8'h70: return 32'(stall[node][class_index]);
        default: return desc.reset_value;
      endcase
    endfunction

    // Model of a write
    function void model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      reg_desc_t desc = describe(addr);
      logic [31:0] byte_mask;
      int unsigned node = (addr - 16'h1000) / 16'h100;
      for (int b = 0; b < 4; b++) byte_mask[b*8+:8] = {8{strb[b]}};
      case (desc.kind)
        KIND_RW: begin
          logic [31:0] old_value = expected(addr);
          rw_value[addr] = (old_value & ~(byte_mask & desc.rw_mask)) |
              (data & byte_mask & desc.rw_mask);
        end
        KIND_W1C: begin
          for (int unsigned n = 0; n < NUM_NODES; n++) begin
            if ((addr == 16'h0030 && n < 32) || (addr == 16'h0034 && n >= 32)) begin
              if ((data & byte_mask) >> (n % 32) & 1) fenced[n] = 1'b0;
            end
          end
        end
        KIND_LOG_INFO: begin
          if (strb[3] && data[31]) begin
            log_valid[node] = 1'b0;
            log_overflow[node] = 1'b0;
            log_count[node] = 0;
            log_first[node] = '0;
          end
        end
        KIND_COUNTER_CLEAR: begin
          int unsigned c = (addr[7:0] == 8'h60) ? 1 : 0;
          completed[node][c] = 0;
          latency_sum[node][c] = 0;
          latency_max[node][c] = 0;
          stall[node][c] = 0;
        end
        default: ;
      endcase
    endfunction

  endclass

  regs_model model = new();

  // Test sequences, kept in a class so that Verilator compiles each one once
  class regs_test;

    // APB access: drive on the falling edge, sample just pulses_before the rising edge
    task apb_access(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                    output logic [31:0] read_data, output logic slverr);
      @(negedge clk_noc);
      apb_req.psel = 1'b1;
      apb_req.penable = 1'b0;
      apb_req.pwrite = write;
      apb_req.paddr = addr;
      apb_req.pwdata = data;
      apb_req.pstrb = write ? strb : 4'b0;
      apb_req.pprot = 3'($urandom);
      @(negedge clk_noc);
      apb_req.penable = 1'b1;
      forever begin
        #4;
        if (apb_rsp.pready) break;
        @(negedge clk_noc);
      end
      read_data = apb_rsp.prdata;
      slverr = apb_rsp.pslverr;
      @(posedge clk_noc);
      #1;
      apb_req.psel = 1'b0;
      apb_req.penable = 1'b0;
    endtask

    task check_read(logic [15:0] addr, string what);
      logic [31:0] data;
      logic slverr;
      logic [31:0] want = model.expected(addr);
      bit listed = model.describe(addr).kind != KIND_UNLISTED;
      apb_access(1'b0, addr, '0, '0, data, slverr);
      if (slverr != !listed) begin
        report_error($sformatf("%s: read %h PSLVERR %b", what, addr, slverr));
      end else if (data !== want) begin
        report_error($sformatf("%s: read %h gave %h, expected %h", what, addr, data, want));
      end
    endtask

    task do_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      logic [31:0] unused_data;
      logic slverr;
      bit listed = model.describe(addr).kind != KIND_UNLISTED;
      apb_access(1'b1, addr, data, strb, unused_data, slverr);
      model.model_write(addr, data, strb);
      if (slverr != !listed) report_error($sformatf("write %h PSLVERR %b", addr, slverr));
    endtask

    // Every listed address, in order
    function void listed_addresses(ref logic [15:0] list[$]);
      list.delete();
      for (int a = 0; a < 16'h1000 + NUM_NODES * 16'h100; a += 4) begin
        if (model.describe(16'(a)).kind != KIND_UNLISTED) list.push_back(16'(a));
      end
    endfunction

    task cycles(int unsigned count);
      repeat (count) @(posedge clk_noc);
    endtask

    task apply_reset();
      @(negedge clk_noc);
      rst_noc_n = 1'b0;
      cycles(3);
      #3;
      if (apb_rsp.pready) report_error("PREADY high in reset");
      @(negedge clk_noc);
      rst_noc_n = 1'b1;
      model.reset();
      model.drain = ni_regs_drain_busy;
    endtask

    task finish_case(string name, int unsigned start_errors);
      if (errors == start_errors) $display("PASS %s", name);
      else $display("FAIL %s", name);
    endtask

    // Outputs against the model
    task check_outputs(string what);
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        logic [15:0] base = 16'h0100 + 16'(r * 16);
        if (regs_fw_cfg.region[r].base != PAGE_W'(model.expected(
                base
            )) || regs_fw_cfg.region[r].limit != PAGE_W'(model.expected(
                base + 4
            )) || regs_fw_cfg.region[r].enable != model.expected(
                base + 8
            ) || {regs_fw_cfg.region[r].write_mask, regs_fw_cfg.region[r].read_mask} !=
                16'(model.expected(
                base + 12
            ))) begin
          report_error($sformatf("%s: region %0d output differs", what, r));
        end
      end
      if (regs_fw_cfg.enable != model.expected(16'h0008)) report_error({what, ": firewall enable"});
      if (regs_rtr_cfg.aging_threshold[0] != AGING_W'(model.expected(
              16'h000C
          )) || regs_rtr_cfg.aging_threshold[1] != AGING_W'(model.expected(
              16'h000C
          ) >> 16)) begin
        report_error({what, ": aging thresholds"});
      end
      if (regs_tgt_cfg.stall_limit != STALL_LIMIT_W'(model.expected(16'h0010))) begin
        report_error({what, ": stall limit"});
      end
      for (int unsigned n = 0; n < NUM_NODES; n++) begin
        logic [15:0] base = 16'h1000 + 16'(n * 256);
        ini_cfg_t want = '0;
        if (model.has_initiator(n)) begin
          want.tenant = TENANT_W'(model.expected(base));
          want.class_threshold = 4'(model.expected(base + 4));
          for (int c = 0; c < 2; c++) begin
            logic [31:0] ctrl = model.expected(base + 16'h28 + 16'(c * 16));
            want.bucket[c].rate = RATE_W'(model.expected(base + 16'h20 + 16'(c * 16)));
            want.bucket[c].depth = DEPTH_W'(model.expected(base + 16'h24 + 16'(c * 16)));
            want.bucket[c].enable = ctrl[0];
            want.bucket[c].mode = reg_mode_e'(ctrl[1]);
            want.bucket[c].escalate = ctrl[27:16];
          end
        end
        if (regs_ini_cfg[n] != want) report_error($sformatf("%s: node %0d settings", what, n));
      end
    endtask

    // Cases
    task case_reset_values(string name);
      logic [15:0] list[$];
      int unsigned start_errors = errors;
      case_errors = 0;
      $display("running %s", name);
      listed_addresses(list);
      foreach (list[i]) check_read(list[i], "reset value");
      check_outputs("reset");
      if (irq_error) report_error("irq_error set after reset");
      finish_case(name, start_errors);
    endtask

    task case_write_read();
      logic [15:0] list[$];
      int unsigned start_errors = errors;
      case_errors = 0;
      $display("running regs_write_read");
      listed_addresses(list);
      foreach (list[i]) begin
        if (model.describe(list[i]).kind inside {KIND_RW, KIND_RO})
          do_write(list[i], $urandom, 4'hF);
      end
      foreach (list[i]) check_read(list[i], "write and read back");
      cycles(2);
      check_outputs("write and read back");
      finish_case("regs_write_read", start_errors);
    endtask

    task case_pstrb();
      logic [15:0] list[$];
      int unsigned start_errors = errors;
      case_errors = 0;
      $display("running regs_pstrb");
      listed_addresses(list);
      for (int round = 0; round < 3; round++) begin
        foreach (list[i]) begin
          if (model.describe(list[i]).kind == KIND_RW) do_write(list[i], $urandom, 4'($urandom));
        end
        foreach (list[i]) begin
          if (model.describe(list[i]).kind == KIND_RW) check_read(list[i], "partial write");
        end
      end
      cycles(2);
      check_outputs("partial write");
      finish_case("regs_pstrb", start_errors);
    endtask

    task case_unlisted();
      int unsigned start_errors = errors;
      logic [15:0] probes[$];
      case_errors = 0;
      $display("running regs_unlisted_slverr");
      probes = '{
          16'h0018,
          16'h001C,
          16'h0038,
          16'h00FC,
          16'h0200,
          16'h0FFC,
          16'h0002,
          16'h0101,
          16'h1008,
          16'h100C,
          16'h102C,
          16'h103C,
          16'h1054,
          16'h105C,
          16'h1074,
          16'h10FC,
          16'hFFFC,
          16'h8000
      };
      probes.push_back(16'h1000 + 16'(NUM_NODES * 256));
      for (int i = 0; i < 40; i++) probes.push_back(16'($urandom));
      foreach (probes[i]) begin
        check_read(probes[i], "unlisted");
        do_write(probes[i], $urandom, 4'hF);
      end
      check_read(16'h0008, "after unlisted writes");
      cycles(2);
      check_outputs("after unlisted writes");
      finish_case("regs_unlisted_slverr", start_errors);
    endtask

    // One error event, seen by the model as the interface specification describes
    task send_error(int unsigned node, err_event_t event_value);
      @(negedge clk_noc);
      ni_regs_err[node] = event_value;
      ni_regs_err[node].valid = 1'b1;
      if (model.has_initiator(node)) begin
        if (!model.log_valid[node]) begin
          model.log_valid[node] = 1'b1;
          model.log_first[node] = event_value;
        end else begin
          model.log_overflow[node] = 1'b1;
        end
        if (model.log_count[node] != 16'hFFFF) model.log_count[node]++;
      end
      @(negedge clk_noc);
      ni_regs_err[node] = '0;
    endtask

    function err_event_t random_error();
      err_event_t value;
      value.valid  = 1'b1;
      value.kind   = err_kind_e'($urandom_range(4, 1));
      value.addr   = {8'($urandom), 32'($urandom)};
      value.axi_id = 8'($urandom);
      value.tenant = 3'($urandom);
      return value;
    endfunction

    task check_node_log(int unsigned node, string what);
      for (int unsigned offset = 'h10; offset <= 'h1C; offset += 4) begin
        check_read(16'h1000 + 16'(node * 256 + offset), what);
      end
      check_read(16'h0028, what);
      check_read(16'h002C, what);
    endtask

    task case_error_log();
      int unsigned start_errors = errors;
      int unsigned node;
      case_errors = 0;
      $display("running regs_error_log");
      for (int unsigned trial = 0; trial < 12; trial++) begin
        node = (trial < 4) ? kind_node(NODE_TABLE, KIND_COMPUTE, trial) :
            $urandom_range(NUM_NODES - 1);
        send_error(node, random_error());
        cycles(3);
        check_node_log(node, "first error");
        for (int i = 0; i < 3; i++) send_error(node, random_error());
        cycles(3);
        check_node_log(node, "later errors");
        // Only a 1 in bit 31 under its strobe clears
        do_write(16'h1018 + 16'(node * 256), 32'h7FFF_FFFF, 4'hF);
        do_write(16'h1018 + 16'(node * 256), 32'h8000_0000, 4'h7);
        check_node_log(node, "no clear");
        do_write(16'h1018 + 16'(node * 256), 32'h8000_0000, 4'h8);
        check_node_log(node, "clear");
        send_error(node, random_error());
        cycles(3);
        check_node_log(node, "first error after clear");
      end
      // Saturation of the count with one event per cycle
      node = kind_node(NODE_TABLE, KIND_COMPUTE, 0);
      @(negedge clk_noc);
      ni_regs_err[node] = random_error();
      do_write(16'h1018 + 16'(node * 256), 32'h8000_0000, 4'h8);
      model.log_first[node] = ni_regs_err[node];
      cycles(70000);
      @(negedge clk_noc);
      ni_regs_err[node] = '0;
      model.log_valid[node] = 1'b1;
      model.log_overflow[node] = 1'b1;
      model.log_count[node] = 16'hFFFF;
      cycles(3);
      check_read(16'h101C + 16'(node * 256), "saturated count");
      check_read(16'h1018 + 16'(node * 256), "saturated count info");
      finish_case("regs_error_log", start_errors);
    endtask

    task case_irq();
      int unsigned start_errors = errors;
      int unsigned node = kind_node(NODE_TABLE, KIND_HOST, 0);
      int unsigned target = kind_node(NODE_TABLE, KIND_HBM, 0);
      case_errors = 0;
      $display("running regs_irq");
      for (int n = 0; n < NUM_NODES; n++) begin
        if (model.log_valid[n]) do_write(16'h1018 + 16'(n * 256), 32'h8000_0000, 4'hF);
      end
      cycles(3);
      if (irq_error) report_error("irq_error with every log clear");
      send_error(node, random_error());
      cycles(4);
      if (!irq_error) report_error("irq_error low with an enabled error log");
      do_write(16'h0014, 32'h2, 4'hF);
      cycles(3);
      if (irq_error) report_error("irq_error high with ERROR_LOG disabled");
      do_write(16'h0014, 32'h1, 4'hF);
      cycles(3);
      if (!irq_error) report_error("irq_error low after ERROR_LOG enabled again");
      do_write(16'h1018 + 16'(node * 256), 32'h8000_0000, 4'h8);
      cycles(3);
      if (irq_error) report_error("irq_error high after the log was cleared");
      // Fence
      @(negedge clk_noc);
      tgt_regs_fenced[target] = 1'b1;
      model.fenced[target] = 1'b1;
      cycles(4);
      if (irq_error) report_error("irq_error high for a fence with FENCE disabled");
      do_write(16'h0014, 32'h3, 4'hF);
      cycles(3);
      if (!irq_error) report_error("irq_error low for a fence with FENCE enabled");
      do_write(target < 32 ? 16'h0030 : 16'h0034, 32'(1) << (target % 32), 4'hF);
      cycles(2);
      @(negedge clk_noc);
      tgt_regs_fenced[target] = 1'b0;
      cycles(3);
      if (irq_error) report_error("irq_error high after the fence was cleared");
      finish_case("regs_irq", start_errors);
    endtask

    task case_fence();
      int unsigned start_errors = errors;
      int unsigned pulses[NUM_NODES];
      case_errors = 0;
      $display("running regs_fence");
      for (int unsigned trial = 0; trial < 8; trial++) begin
        int unsigned node = $urandom_range(NUM_NODES - 1);
        logic [15:0] addr = (node < 32) ? 16'h0030 : 16'h0034;
        @(negedge clk_noc);
        tgt_regs_fenced[node] = 1'b1;
        model.fenced[node] = 1'b1;
        cycles(2);
        @(negedge clk_noc);
        tgt_regs_fenced[node] = 1'b0;
        cycles(4);
        check_read(16'h0030, "sticky fence");
        check_read(16'h0034, "sticky fence");
        // Writing 0, or 1 under a cleared strobe, leaves it set
        do_write(addr, 32'h0, 4'hF);
        do_write(addr, 32'(1) << (node % 32), ~(4'(1) << ((node % 32) / 8)));
        check_read(addr, "fence kept");
        for (int n = 0; n < NUM_NODES; n++) pulses[n] = fence_clear_pulses[n];
        // The target stays fenced for a few cycles after the clear pulse
        @(negedge clk_noc);
        tgt_regs_fenced[node] = 1'b1;
        cycles(2);
        do_write(addr, 32'(1) << (node % 32), 4'hF);
        cycles(3);
        @(negedge clk_noc);
        tgt_regs_fenced[node] = 1'b0;
        cycles(3);
        check_read(addr, "fence cleared");
        for (int n = 0; n < NUM_NODES; n++) begin
          int unsigned want = pulses[n] + ((n == node) ? 1 : 0);
          if (fence_clear_pulses[n] != want) begin
            report_error($sformatf(
                         "node %0d: %0d clear pulses, expected %0d",
                         n,
                         fence_clear_pulses[n] - pulses[n],
                         want - pulses[n]
                         ));
          end
        end
      end
      finish_case("regs_fence", start_errors);
    endtask

    // A clear written while a fence is on its way. The trip reaches the target some cycles
    // before or after the clear pulse does, and the status must end in agreement with the fence.
    task case_fence_clear_race();
      int unsigned start_errors = errors;
      int unsigned outcomes[2] = '{0, 0};
      case_errors = 0;
      $display("running regs_fence_clear_race");
      target_fence_on = 1'b1;
      do_write(16'h0014, 32'h3, 4'hF);
      for (int unsigned trial = 0; trial < 40; trial++) begin
        int unsigned node;
        logic [15:0] addr;
        int offset = int'(trial % 10) - 5;
        int unsigned setup = 6;
        int unsigned trip = 6 + 1 + offset + 1;
        int unsigned last = (trip > setup + 2) ? trip : setup + 2;
        bit stands;
        do node = $urandom_range(NUM_NODES - 1); while (!kind_has_target(NODE_TABLE[node]));
        addr = (node < 32) ? 16'h0030 : 16'h0034;

        // Drive the clear write and the trip cycle by cycle
        for (int unsigned step = 0; step <= last; step++) begin
          @(negedge clk_noc);
          apb_req.psel = (step == setup || step == setup + 1);
          apb_req.penable = (step == setup + 1);
          apb_req.pwrite = 1'b1;
          apb_req.paddr = addr;
          apb_req.pwdata = 32'(1) << (node % 32);
          apb_req.pstrb = 4'hF;
          target_trip[node] = (step == trip);
        end
        @(negedge clk_noc);
        apb_req.psel = 1'b0;
        apb_req.penable = 1'b0;
        target_trip = '0;
        model.model_write(addr, 32'(1) << (node % 32), 4'hF);

        // The write's clear reaches the target one cycle after its access cycle
        stands = (trip > setup + 2);
        if (target_fenced[node] !== stands) begin
          report_error($sformatf("trip %0d cycles after the write: target fence %b, expected %b",
                                 offset + 1, target_fenced[node], stands));
        end
        model.fenced[node] = target_fenced[node];
        outcomes[target_fenced[node]]++;
        cycles(6);
        check_read(addr, $sformatf("trip %0d cycles after the clear write", offset + 1));
        if (irq_error !== target_fenced[node]) begin
          report_error($sformatf("trip %0d cycles after the clear write: irq_error %b, fence %b",
                                 offset + 1, irq_error, target_fenced[node]));
        end

        // Clear again, so a bit left behind does not spill into the next trial
        do_write(addr, 32'(1) << (node % 32), 4'hF);
        cycles(6);
        check_read(addr, "fence cleared after the race");
      end
      if (outcomes[0] == 0 || outcomes[1] == 0) begin
        report_error($sformatf("%0d fences ended and %0d stood, both orders must occur", outcomes[0],
                               outcomes[1]));
      end
      target_fence_on = 1'b0;
      finish_case("regs_fence_clear_race", start_errors);
    endtask

    task case_drain();
      int unsigned start_errors = errors;
      case_errors = 0;
      $display("running regs_drain");
      for (int trial = 0; trial < 10; trial++) begin
        @(negedge clk_noc);
        for (int n = 0; n < NUM_NODES; n++) ni_regs_drain_busy[n] = 1'($urandom);
        model.drain = ni_regs_drain_busy;
        cycles(3);
        check_read(16'h0020, "drain");
        check_read(16'h0024, "drain");
      end
      finish_case("regs_drain", start_errors);
    endtask

    task case_fw_written();
      int unsigned start_errors = errors;
      int unsigned pulses_before;
      case_errors = 0;
      $display("running regs_fw_written");
      for (int trial = 0; trial < 40; trial++) begin
        logic [15:0] addr;
        bit is_fw;
        case ($urandom_range(
            3
        ))
          0: addr = 16'h0008;
          1: addr = 16'h0100 + 16'($urandom_range(63) * 4);
          2: addr = 16'h000C;
          default: addr = 16'h1000 + 16'($urandom_range(NUM_NODES - 1) * 256);
        endcase
        is_fw = (addr == 16'h0008) || (addr >= 16'h0100 && addr < 16'h0200);
        pulses_before = fw_written_pulses;
        do_write(addr, $urandom, 4'($urandom));
        cycles(3);
        if (fw_written_pulses - pulses_before != (is_fw ? 1 : 0)) begin
          report_error($sformatf(
                       "write %h gave %0d firewall pulses", addr, fw_written_pulses - pulses_before
                       ));
        end
        check_outputs("firewall write");
      end
      finish_case("regs_fw_written", start_errors);
    endtask

    task case_counters();
      int unsigned start_errors = errors;
      case_errors = 0;
      $display("running regs_counters");
      for (int round = 0; round < 3; round++) begin
        for (int cycle = 0; cycle < 3000; cycle++) begin
          @(negedge clk_noc);
          for (int n = 0; n < NUM_NODES; n++) begin
            for (int c = 0; c < 2; c++) begin
              ni_regs_stat[n][c].done = ($urandom_range(3) == 0);
              ni_regs_stat[n][c].latency = ($urandom_range(99) == 0) ? 16'($urandom) :
                  16'($urandom_range(200));
              ni_regs_stat[n][c].stall = ($urandom_range(4) == 0);
              if (model.has_initiator(n)) begin
                if (ni_regs_stat[n][c].done) begin
                  model.completed[n][c]++;
                  model.latency_sum[n][c] += ni_regs_stat[n][c].latency;
                  if (ni_regs_stat[n][c].latency > model.latency_max[n][c]) begin
                    model.latency_max[n][c] = ni_regs_stat[n][c].latency;
                  end
                end
                if (ni_regs_stat[n][c].stall) model.stall[n][c]++;
              end
            end
          end
        end
        @(negedge clk_noc);
        ni_regs_stat = '0;
        cycles(3);
        for (int n = 0; n < NUM_NODES; n++) begin
          for (int unsigned offset = 'h40; offset <= 'h70; offset += 4) begin
            if (model.describe(16'h1000 + 16'(n * 256 + offset)).kind != KIND_UNLISTED) begin
              check_read(16'h1000 + 16'(n * 256 + offset), "counters");
            end
          end
        end
        // Clear one class of some nodes with any write
        for (int n = 0; n < NUM_NODES; n += 3) begin
          do_write(16'h1000 + 16'(n * 256) + ((round % 2) ? 16'h60 : 16'h40), $urandom,
                   4'($urandom));
        end
        for (int n = 0; n < NUM_NODES; n += 3) begin
          check_read(16'h1040 + 16'(n * 256), "after clear");
          check_read(16'h1064 + 16'(n * 256), "after clear");
        end
      end
      finish_case("regs_counters", start_errors);
    endtask

    task case_first_access();
      int unsigned start_errors = errors;
      logic [31:0] data;
      logic slverr;
      case_errors = 0;
      $display("running regs_first_access_after_reset");
      for (int trial = 0; trial < 3; trial++) begin
        do_write(16'h0010, $urandom, 4'hF);
        @(negedge clk_noc);
        rst_noc_n = 1'b0;
        cycles(2);
        #3;
        if (apb_rsp.pready) report_error("PREADY high in reset");
        // Release, then start the setup phase in the first cycle after the block's own reset
        // stage has released it, one cycle later
        @(negedge clk_noc);
        rst_noc_n = 1'b1;
        model.reset();
        model.drain = ni_regs_drain_busy;
        @(negedge clk_noc);
        if (apb_rsp.pready) report_error("PREADY high before the reset stage released");
        apb_req.psel = 1'b1;
        apb_req.penable = 1'b0;
        apb_req.pwrite = (trial == 1);
        apb_req.paddr = (trial == 2) ? 16'h0000 : 16'h0010;
        apb_req.pwdata = 32'h0000_1234;
        apb_req.pstrb = 4'hF;
        @(negedge clk_noc);
        apb_req.penable = 1'b1;
        #4;
        if (!apb_rsp.pready) report_error("first access after reset waited");
        data   = apb_rsp.prdata;
        slverr = apb_rsp.pslverr;
        @(posedge clk_noc);
        #1;
        apb_req.psel = 1'b0;
        apb_req.penable = 1'b0;
        if (trial == 1) begin
          model.model_write(16'h0010, 32'h0000_1234, 4'hF);
        end else if (data !== model.expected(apb_req.paddr) || slverr) begin
          report_error($sformatf("first read after reset gave %h", data));
        end
        check_read(16'h0010, "after the first access");
      end
      finish_case("regs_first_access_after_reset", start_errors);
    endtask

  endclass

  initial begin
    regs_test test = new();
    #1;
    rst_noc_n = 1'b0;
    test.apply_reset();
    test.case_reset_values("regs_reset_values");
    test.case_write_read();
    test.case_pstrb();
    test.case_unlisted();
    test.apply_reset();
    test.case_error_log();
    test.case_irq();
    test.case_fence();
    test.case_fence_clear_race();
    test.case_drain();
    test.case_fw_written();
    test.case_counters();
    test.apply_reset();
    test.case_first_access();
    test.case_reset_values("regs_reset_values_after_reset");
    $display("register block: %0d errors", errors);
    if (errors != 0) $fatal(1, "register block test failed");
    $finish;
  end

endmodule
