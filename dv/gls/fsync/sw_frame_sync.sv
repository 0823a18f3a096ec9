// Frame sync netlist behind the interfaces of the RTL unit, for the unit bench

module sw_frame_sync
  import sw_pkg::*;
#(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    sw_symbol_if.sink        symbol,
    sw_writeback_if.source   writeback,
    sw_soft_if.writer        soft_ring,
    sw_post_if.source        post,
    sw_header_if.user        header,
    sw_descriptor_if.user    descriptor,
    sw_event_if.source       events
);

  logic [NumChannels*HeaderInfoBits-1:0] header_bits;

  // Synthesis flattens the unpacked header array with channel 0 in the top bits
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_header
    assign header_bits[(NumChannels-1-channel)*HeaderInfoBits+:HeaderInfoBits] = header.bits[channel];
  end

  \sw_frame_sync$sw_bdm_top.u_frame_sync u_netlist (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .\writeback.valid            (writeback.valid),
      .\writeback.channel          (writeback.channel),
      .\writeback.ctx              (writeback.ctx),
      .\writeback.mode             (writeback.mode),
      .\writeback.step             (writeback.step),
      .\writeback.flush            (writeback.flush),
      .\writeback.rearm_wait       (writeback.rearm_wait),
      .\writeback.wait_header      (writeback.wait_header),
      .\writeback.wait_descriptor  (writeback.wait_descriptor),
      .\soft_ring.valid            (soft_ring.valid),
      .\soft_ring.channel          (soft_ring.channel),
      .\soft_ring.data             (soft_ring.data),
      .\soft_ring.room             (soft_ring.room),
      .\post.valid                 (post.valid),
      .\post.kind                  (post.kind),
      .\post.channel               (post.channel),
      .\post.slot                  (post.slot),
      .\post.symbols               (post.symbols),
      .\post.header                (post.header),
      .\post.status                (post.status),
      .\header.ready               (header.ready),
      .\header.bits                (header_bits),
      .\header.take                (header.take),
      .\header.take_channel        (header.take_channel),
      .\descriptor.free            (descriptor.free),
      .\descriptor.next_slot       (descriptor.next_slot),
      .\descriptor.allocate        (descriptor.allocate),
      .\descriptor.allocate_channel (descriptor.allocate_channel),
      .\descriptor.write           (descriptor.write),
      .\descriptor.write_channel   (descriptor.write_channel),
      .\descriptor.write_slot      (descriptor.write_slot),
      .\descriptor.write_data      (descriptor.write_data),
      .\events.valid               (events.valid),
      .\events.channel             (events.channel),
      .\events.kind                (events.kind),
      .\symbol.valid               (symbol.valid),
      .\symbol.channel             (symbol.channel),
      .\symbol.symbol              (symbol.symbol)
  );

endmodule
