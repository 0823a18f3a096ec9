// One-read-one-write RAM built from ASAP7 fake register-file macros, used by sw_ram_1r1w in
// synthesis

module sw_macro_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_address_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_address_i,
    input  logic [    Width-1:0] wdata_i
);

  // Macro choice by depth
  localparam int unsigned MacroDepth = (Depth >= 128) ? 128 : (Depth >= 64) ? 64 : 32;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [PaddedWidth-1:0] wdata_padded;
  logic [PaddedWidth-1:0] rdata_row[Rows];
  logic [RowWidth-1:0] read_row;
  logic [RowWidth-1:0] write_row;
  logic [RowWidth-1:0] read_row_q;

  assign wdata_padded = PaddedWidth'(wdata_i);

  if (Rows > 1) begin : g_row
    assign read_row  = read_address_i[AddrWidth-1:MacroAddrWidth];
    assign write_row = write_address_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_single_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_row_q <= read_row;
    end
  end

  assign rdata_o = rdata_row[read_row_q][Width-1:0];

  for (genvar r = 0; r < Rows; r++) begin : g_rows
    logic read_select;
    logic write_select;
    assign read_select  = read_i && (read_row == RowWidth'(r));
    assign write_select = write_i && (write_row == RowWidth'(r));

    for (genvar c = 0; c < Columns; c++) begin : g_columns
      logic [MacroWidth-1:0] rdata;
      assign rdata_row[r][c*MacroWidth+:MacroWidth] = rdata;

      if (MacroDepth == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_select),
            .raddr_in (MacroAddrWidth'(read_address_i)),
            .rdata_out(rdata),
            .wen_in   (write_select),
            .waddr_in (MacroAddrWidth'(write_address_i)),
            .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
        );
      end else if (MacroDepth == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_select),
            .raddr_in (MacroAddrWidth'(read_address_i)),
            .rdata_out(rdata),
            .wen_in   (write_select),
            .waddr_in (MacroAddrWidth'(write_address_i)),
            .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_select),
            .raddr_in (MacroAddrWidth'(read_address_i)),
            .rdata_out(rdata),
            .wen_in   (write_select),
            .waddr_in (MacroAddrWidth'(write_address_i)),
            .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
        );
      end
    end
  end

endmodule
