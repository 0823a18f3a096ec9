// Burst descriptors, two slots per channel taken in turn. Frame sync allocates a slot when it
// finds a UW and writes the descriptor later. The slot is given back when the channel's report
// for it has left the block.

module sw_descriptor_store #(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and writes from frame sync
    output logic                [      NumChannels-1:0] free_o,
    output logic                [      NumChannels-1:0] next_slot_o,
    input  logic                                        allocate_i,
    input  logic                [ChannelIndexWidth-1:0] allocate_channel_i,
    input  logic                                        write_i,
    input  logic                [ChannelIndexWidth-1:0] write_channel_i,
    input  logic                                        write_slot_i,
    input  sw_pkg::descriptor_t                         write_data_i,

    // Formatter read, data one cycle later
    input  logic                                        read_i,
    input  logic                [ChannelIndexWidth-1:0] read_channel_i,
    input  logic                                        read_slot_i,
    output sw_pkg::descriptor_t                         read_data_o,

    // Slot given back
    input logic                         release_i,
    input logic [ChannelIndexWidth-1:0] release_channel_i,
    input logic                         release_slot_i
);

  import sw_pkg::*;

  localparam int unsigned Slots = 2 * NumChannels;

  logic [1:0] used[NumChannels];
  logic [NumChannels-1:0] next_slot;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic allocate;
    logic give_back;

    assign allocate  = allocate_i && (allocate_channel_i == ChannelIndexWidth'(ch));
    assign give_back = release_i && (release_channel_i == ChannelIndexWidth'(ch));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        used[ch]      <= '0;
        next_slot[ch] <= 1'b0;
      end else begin
        for (int slot = 0; slot < 2; slot++) begin
          if (allocate && (next_slot[ch] == 1'(slot))) begin
            used[ch][slot] <= 1'b1;
          end else if (give_back && (release_slot_i == 1'(slot))) begin
            used[ch][slot] <= 1'b0;
          end
        end
        if (allocate) begin
          next_slot[ch] <= !next_slot[ch];
        end
      end
    end

    assign free_o[ch] = !(used[ch][0] && used[ch][1]);
  end

  assign next_slot_o = next_slot;

  sw_ram_1r1w #(
      .Depth(Slots),
      .Width($bits(descriptor_t))
  ) u_ram (
      .clk_i          (clk_i),
      .read_i         (read_i),
      .read_address_i ({read_channel_i, read_slot_i}),
      .rdata_o        (read_data_o),
      .write_i        (write_i),
      .write_address_i({write_channel_i, write_slot_i}),
      .wdata_i        (write_data_i)
  );

endmodule
