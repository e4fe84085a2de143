// ASAP7 macro models for the wrapper testbench

// Register file: read data one cycle after a read enable, unknown otherwise, and unknown on a
// read of the row written in the same cycle
module tb_regfile_model #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= memory_q[raddr_in];
    else rdata_out <= 'x;
  end

endmodule

// One-port RAM: read data one cycle after a read, unknown after a write or an idle cycle
module tb_ram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 21
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) memory_q[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= memory_q[addr_in];
    else rd_out <= 'x;
  end

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
  tb_regfile_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  tb_regfile_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  tb_regfile_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);
  tb_ram_model #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);
  tb_ram_model #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  tb_ram_model #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  tb_ram_model #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  tb_ram_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  tb_ram_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  tb_ram_model #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  tb_ram_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  tb_ram_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule
