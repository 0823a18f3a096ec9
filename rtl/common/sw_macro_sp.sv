// Single-port RAM built from ASAP7 fake SRAM macros, used by sw_ram_sp in synthesis

module sw_macro_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] address_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Macro choice by depth
  localparam int unsigned MacroDepth =
      (Depth >= 2048) ? 2048 : (Depth >= 256) ? 256 : (Depth >= 128) ? 128 : (Depth >= 64) ? 64 : 32;
  localparam int unsigned MacroWidth =
      (MacroDepth == 2048) ? 39 :
      (MacroDepth == 256) ? ((Width >= 256) ? 256 : (Width >= 128) ? 128 : 64) :
      (MacroDepth == 128) ? 64 :
      (MacroDepth == 64) ? ((Width >= 128) ? 256 : 28) : 46;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [PaddedWidth-1:0] wdata_padded;
  logic [PaddedWidth-1:0] rdata_row[Rows];
  logic [RowWidth-1:0] row;
  logic [RowWidth-1:0] row_read;

  assign wdata_padded = PaddedWidth'(wdata_i);

  if (Rows > 1) begin : g_row
    assign row = address_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_single_row
    assign row = '0;
  end

  always_ff @(posedge clk_i) begin
    if (enable_i && !write_i) begin
      row_read <= row;
    end
  end

  assign rdata_o = rdata_row[row_read][Width-1:0];

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    logic select;
    assign select = enable_i && (row == RowWidth'(r));

    for (genvar c = 0; c < Columns; c++) begin : g_columns
      logic [MacroAddrWidth-1:0] address;
      logic [MacroWidth-1:0] wdata;
      logic [MacroWidth-1:0] rdata;

      assign address = MacroAddrWidth'(address_i);
      assign wdata = wdata_padded[c*MacroWidth+:MacroWidth];
      assign rdata_row[r][c*MacroWidth+:MacroWidth] = rdata;

      if (MacroDepth == 2048) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else if (MacroDepth == 256 && MacroWidth == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else if (MacroDepth == 256 && MacroWidth == 128) begin : g_256x128
        fakeram_256x128 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else if (MacroDepth == 256) begin : g_256x64
        fakeram_256x64 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else if (MacroDepth == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else if (MacroDepth == 64 && MacroWidth == 256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else if (MacroDepth == 64) begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end else begin : g_32x46
        fakeram_32x46 u_macro (
            .clk   (clk_i),
            .ce_in (select),
            .we_in (write_i),
            .addr_in(address),
            .wd_in (wdata),
            .rd_out(rdata)
        );
      end
    end
  end

endmodule
