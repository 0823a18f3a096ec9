// Descriptor slots: allocated only when free, written and given back only while allocated,
// given back in the order they were taken

module sw_ctrl_slots_chk #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned ChannelIndexWidth = 5
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [      NumChannels-1:0] free,
    input logic [      NumChannels-1:0] next_slot,
    input logic                         allocate,
    input logic [ChannelIndexWidth-1:0] allocate_channel,
    input logic                         write,
    input logic [ChannelIndexWidth-1:0] write_channel,
    input logic                         write_slot,
    input logic                         give_back,
    input logic [ChannelIndexWidth-1:0] give_back_channel,
    input logic                         give_back_slot
);

  logic [1:0] taken[NumChannels];
  logic oldest[NumChannels];

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic allocate_here;
    logic give_back_here;

    assign allocate_here  = allocate && (allocate_channel == ChannelIndexWidth'(ch));
    assign give_back_here = give_back && (give_back_channel == ChannelIndexWidth'(ch));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        taken[ch]  <= '0;
        oldest[ch] <= 1'b0;
      end else begin
        if (allocate_here) begin
          taken[ch][next_slot[ch]] <= 1'b1;
        end
        if (give_back_here) begin
          taken[ch][give_back_slot] <= 1'b0;
          oldest[ch] <= !oldest[ch];
        end
      end
    end

    a_no_double_allocation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        allocate_here |-> free[ch] && !taken[ch][next_slot[ch]]);
    a_free_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free[ch] == !(&taken[ch]));
    a_give_back_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        give_back_here |-> taken[ch][give_back_slot] && (give_back_slot == oldest[ch]));
    a_write_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write && (write_channel == ChannelIndexWidth'(ch)) |-> taken[ch][write_slot]);
  end

endmodule

bind sw_descriptor_store sw_ctrl_slots_chk #(
    .NumChannels      (NumChannels),
    .ChannelIndexWidth(ChannelIndexWidth)
) u_slots_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .free             (free_o),
    .next_slot        (next_slot_o),
    .allocate         (allocate_i),
    .allocate_channel (allocate_channel_i),
    .write            (write_i),
    .write_channel    (write_channel_i),
    .write_slot       (write_slot_i),
    .give_back        (release_i),
    .give_back_channel(release_channel_i),
    .give_back_slot   (release_slot_i)
);
