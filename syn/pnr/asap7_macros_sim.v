// Behavioural views of the ASAP7 fake SRAM macros for gate-level simulation.
// Contents start unknown. The macro output is not held, so a clock without a
// read leaves it unknown.
`timescale 1ns / 1ps

module fakeram7_2048x39 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [10:0]    addr_in,
    input  [38:0]   wd_in,
    output reg [38:0] rd_out
);
  reg [38:0] mem[0:2047];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {39{1'bx}};
  end
endmodule

module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [7:0]    addr_in,
    input  [255:0]   wd_in,
    output reg [255:0] rd_out
);
  reg [255:0] mem[0:255];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {256{1'bx}};
  end
endmodule

module fakeram7_256x32 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [7:0]    addr_in,
    input  [31:0]   wd_in,
    output reg [31:0] rd_out
);
  reg [31:0] mem[0:255];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {32{1'bx}};
  end
endmodule

module fakeram7_256x34 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [7:0]    addr_in,
    input  [33:0]   wd_in,
    output reg [33:0] rd_out
);
  reg [33:0] mem[0:255];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {34{1'bx}};
  end
endmodule

module fakeram7_128x64 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [6:0]    addr_in,
    input  [63:0]   wd_in,
    output reg [63:0] rd_out
);
  reg [63:0] mem[0:127];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {64{1'bx}};
  end
endmodule

module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [5:0]    addr_in,
    input  [255:0]   wd_in,
    output reg [255:0] rd_out
);
  reg [255:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {256{1'bx}};
  end
endmodule

module fakeram7_64x21 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [5:0]    addr_in,
    input  [20:0]   wd_in,
    output reg [20:0] rd_out
);
  reg [20:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {21{1'bx}};
  end
endmodule

module fakeram7_64x25 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [5:0]    addr_in,
    input  [24:0]   wd_in,
    output reg [24:0] rd_out
);
  reg [24:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {25{1'bx}};
  end
endmodule

module fakeram7_64x28 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [5:0]    addr_in,
    input  [27:0]   wd_in,
    output reg [27:0] rd_out
);
  reg [27:0] mem[0:63];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {28{1'bx}};
  end
endmodule

module fakeregfile_128x64 (
    input              rclk,
    input              wclk,
    input              ren_in,
    input  [6:0]    raddr_in,
    output reg [63:0] rdata_out,
    input              wen_in,
    input  [6:0]    waddr_in,
    input  [63:0]   wdata_in,
    input  [63:0]   wmask_in
);
  reg [63:0] mem[0:127];
  integer i;
  always @(posedge wclk) begin
    if (wen_in) begin
      for (i = 0; i < 64; i = i + 1) if (wmask_in[i]) mem[waddr_in][i] <= wdata_in[i];
    end
  end
  always @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : {64{1'bx}};
  end
endmodule

module fakeregfile_64x64 (
    input              rclk,
    input              wclk,
    input              ren_in,
    input  [5:0]    raddr_in,
    output reg [63:0] rdata_out,
    input              wen_in,
    input  [5:0]    waddr_in,
    input  [63:0]   wdata_in,
    input  [63:0]   wmask_in
);
  reg [63:0] mem[0:63];
  integer i;
  always @(posedge wclk) begin
    if (wen_in) begin
      for (i = 0; i < 64; i = i + 1) if (wmask_in[i]) mem[waddr_in][i] <= wdata_in[i];
    end
  end
  always @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : {64{1'bx}};
  end
endmodule

module fakeregfile_32x46 (
    input              rclk,
    input              wclk,
    input              ren_in,
    input  [4:0]    raddr_in,
    output reg [45:0] rdata_out,
    input              wen_in,
    input  [4:0]    waddr_in,
    input  [45:0]   wdata_in,
    input  [45:0]   wmask_in
);
  reg [45:0] mem[0:31];
  integer i;
  always @(posedge wclk) begin
    if (wen_in) begin
      for (i = 0; i < 46; i = i + 1) if (wmask_in[i]) mem[waddr_in][i] <= wdata_in[i];
    end
  end
  always @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : {46{1'bx}};
  end
endmodule
