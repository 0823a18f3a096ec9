// One-read-one-write RAM, read data one cycle after the request

module sw_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit AlwaysMacro = 1'b0,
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

  // Arrays of 4,096 bits or less stay in flops unless AlwaysMacro is set
`ifdef SW_MACROS
  localparam bit UseMacro = AlwaysMacro || (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SW_MACROS
    sw_macro_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_macro (
        .clk_i          (clk_i),
        .read_i         (read_i),
        .read_address_i (read_address_i),
        .rdata_o        (rdata_o),
        .write_i        (write_i),
        .write_address_i(write_address_i),
        .wdata_i        (wdata_i)
    );
`endif
  end else begin : g_flops
    logic [Width-1:0] memory[Depth];

    // A read of the word being written returns the old contents, as in the macros
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_o <= memory[read_address_i];
      end
      if (write_i) begin
        memory[write_address_i] <= wdata_i;
      end
    end
  end

endmodule
