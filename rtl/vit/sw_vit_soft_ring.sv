// Soft symbol rings, eight symbols to a RAM word. Each channel gathers its current word in
// flops and writes it once the eighth symbol arrives. A read of a symbol that still sits in
// the gathered word is served from the flops.

module sw_vit_soft_ring
  import sw_pkg::*;
#(
    parameter  int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   write_i,
    input logic  [IndexWidth-1:0] write_channel_i,
    input soft_t                  wdata_i,

    // Read data follows one cycle after the request
    input  logic                          read_i,
    input  logic  [       IndexWidth-1:0] read_channel_i,
    input  logic  [SoftRingAddrWidth-1:0] read_address_i,
    output soft_t                         rdata_o
);

  localparam int unsigned WordSymbols = 8;
  localparam int unsigned LaneWidth = $clog2(WordSymbols);
  localparam int unsigned WordWidth = WordSymbols * $bits(soft_t);

  logic [SoftRingAddrWidth-1:0] position_q[NumChannels];
  soft_t gathered_q[NumChannels][WordSymbols-1];
  logic [SoftRingAddrWidth-1:0] write_position;
  logic [SoftRingAddrWidth-1:0] read_position;
  logic word_write;
  logic [WordWidth-1:0] word_wdata;
  logic [WordWidth-1:0] word_rdata;
  logic bypass_q;
  logic [LaneWidth-1:0] lane_q;
  soft_t gathered_symbol_q;

  assign write_position = position_q[write_channel_i];
  assign read_position  = position_q[read_channel_i];

  // Gather
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        position_q[channel] <= '0;
      end
    end else if (write_i) begin
      position_q[write_channel_i] <= write_position + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i && (write_position[LaneWidth-1:0] != LaneWidth'(WordSymbols - 1))) begin
      gathered_q[write_channel_i][write_position[LaneWidth-1:0]] <= wdata_i;
    end
  end

  assign word_write = write_i && (write_position[LaneWidth-1:0] == LaneWidth'(WordSymbols - 1));

  always_comb begin
    word_wdata = '0;
    for (int unsigned lane = 0; lane < WordSymbols - 1; lane++) begin
      word_wdata[lane*$bits(soft_t)+:$bits(soft_t)] = gathered_q[write_channel_i][lane];
    end
    word_wdata[WordWidth-1-:$bits(soft_t)] = wdata_i;
  end

  sw_ram_1r1w #(
      .Depth(NumChannels * (SoftRingDepth / WordSymbols)),
      .Width(WordWidth)
  ) u_ring (
      .clk_i          (clk_i),
      .read_i         (read_i),
      .read_address_i ({read_channel_i, read_address_i[SoftRingAddrWidth-1:LaneWidth]}),
      .rdata_o        (word_rdata),
      .write_i        (word_write),
      .write_address_i({write_channel_i, write_position[SoftRingAddrWidth-1:LaneWidth]}),
      .wdata_i        (word_wdata)
  );

  // Read from the word being gathered when the symbol has not reached the RAM
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      bypass_q <= (read_address_i[SoftRingAddrWidth-1:LaneWidth] ==
                   read_position[SoftRingAddrWidth-1:LaneWidth]) &&
          (read_address_i[LaneWidth-1:0] < read_position[LaneWidth-1:0]);
      lane_q <= read_address_i[LaneWidth-1:0];
      gathered_symbol_q <= gathered_q[read_channel_i][read_address_i[LaneWidth-1:0]];
    end
  end

  assign rdata_o = bypass_q ? gathered_symbol_q : word_rdata[{lane_q, 3'b000}+:$bits(soft_t)];

endmodule
