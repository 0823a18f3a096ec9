// Behavioural models of the ASAP7 fake memory macros for simulation of macro-mapped netlists
// Written by gen_fake_macros.py

module fakeram7_2048x39 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [10:0]  addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);
  reg [38:0] memory[0:2047];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram7_256x256 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [7:0]  addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);
  reg [255:0] memory[0:255];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram_256x128 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [7:0]  addr_in,
    input  wire [127:0] wd_in,
    output reg  [127:0] rd_out
);
  reg [127:0] memory[0:255];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram_256x64 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [7:0]  addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);
  reg [63:0] memory[0:255];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram7_128x64 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [6:0]  addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);
  reg [63:0] memory[0:127];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram7_64x256 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [5:0]  addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);
  reg [255:0] memory[0:63];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram7_64x28 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [5:0]  addr_in,
    input  wire [27:0] wd_in,
    output reg  [27:0] rd_out
);
  reg [27:0] memory[0:63];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeram_32x46 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [4:0]  addr_in,
    input  wire [45:0] wd_in,
    output reg  [45:0] rd_out
);
  reg [45:0] memory[0:31];
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end
endmodule

module fakeregfile_128x64 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          ren_in,
    input  wire [6:0]  raddr_in,
    output reg  [63:0] rdata_out,
    input  wire          wen_in,
    input  wire [6:0]  waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] memory[0:127];
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end
  always @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
endmodule

module fakeregfile_64x64 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          ren_in,
    input  wire [5:0]  raddr_in,
    output reg  [63:0] rdata_out,
    input  wire          wen_in,
    input  wire [5:0]  waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
  reg [63:0] memory[0:63];
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end
  always @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
endmodule

module fakeregfile_32x46 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          ren_in,
    input  wire [4:0]  raddr_in,
    output reg  [45:0] rdata_out,
    input  wire          wen_in,
    input  wire [4:0]  waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
  reg [45:0] memory[0:31];
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end
  always @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
endmodule
