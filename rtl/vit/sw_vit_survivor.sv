// Survivor rings of 128 steps per channel and the two-region header buffer

module sw_vit_survivor
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter  int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,

    input logic                         write_i,
    input logic                         write_header_i,
    input logic [       IndexWidth-1:0] write_channel_i,
    input logic [SurvivorAddrWidth-1:0] write_address_i,
    input logic [        NumStates-1:0] wdata_i,

    // Read data follows two cycles after the request
    input  logic                         read_i,
    input  logic                         read_header_i,
    input  logic [       IndexWidth-1:0] read_channel_i,
    input  logic [SurvivorAddrWidth-1:0] read_address_i,
    output logic [        NumStates-1:0] rdata_o
);

  logic [NumStates-1:0] ring_rdata[NumChannels];
  logic [NumStates-1:0] header_rdata;
  logic select_header_q;
  logic [IndexWidth-1:0] select_channel_q;

  // Per-channel rings
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_ring
    sw_ram_1r1w #(
        .Depth(SurvivorSteps),
        .Width(NumStates)
    ) u_ring (
        .clk_i          (clk_i),
        .read_i         (read_i && !read_header_i && (read_channel_i == IndexWidth'(channel))),
        .read_address_i (read_address_i),
        .rdata_o        (ring_rdata[channel]),
        .write_i        (write_i && !write_header_i && (write_channel_i == IndexWidth'(channel))),
        .write_address_i(write_address_i),
        .wdata_i        (wdata_i)
    );
  end

  // Header regions
  sw_ram_1r1w #(
      .Depth(2 * HeaderRegionSteps),
      .Width(NumStates)
  ) u_header (
      .clk_i          (clk_i),
      .read_i         (read_i && read_header_i),
      .read_address_i (read_address_i),
      .rdata_o        (header_rdata),
      .write_i        (write_i && write_header_i),
      .write_address_i(write_address_i),
      .wdata_i        (wdata_i)
  );

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      select_header_q  <= read_header_i;
      select_channel_q <= read_channel_i;
    end
    rdata_o <= select_header_q ? header_rdata : ring_rdata[select_channel_q];
  end

endmodule
