// Single-port RAM, one access per cycle, read data one cycle after the request

module sw_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] address_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SW_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SW_MACROS
    sw_macro_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_macro (
        .clk_i    (clk_i),
        .enable_i (enable_i),
        .write_i  (write_i),
        .address_i(address_i),
        .wdata_i  (wdata_i),
        .rdata_o  (rdata_o)
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          memory[address_i] <= wdata_i;
        end else begin
          rdata_o <= memory[address_i];
        end
      end
    end
  end

endmodule
