// Ring RAM stand-in with free read data, since no proof depends on sample values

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

  (* anyseq *) logic [Width-1:0] any_data;

  logic unused;
  assign unused = enable_i ^ write_i ^ (^address_i) ^ (^wdata_i);

  always_ff @(posedge clk_i) begin
    rdata_o <= any_data;
  end

endmodule
