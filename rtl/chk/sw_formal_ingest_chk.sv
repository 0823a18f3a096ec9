// Ring fill against the sample count and cursor, and the write-back of a flush issue

module sw_formal_ingest_chk
  import sw_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned FillWidth = 10,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input mode_e                               mode_q         [NumChannels],
    input logic        [       CountWidth-1:0] cursor_q       [NumChannels],
    input logic signed [        FillWidth-1:0] fill_q         [NumChannels],
    input logic        [       CountWidth-1:0] sample_count_q [NumChannels],
    input logic        [      NumChannels-1:0] overflow_q,
    input logic                                input_valid_q,
    input logic        [ChannelIndexWidth-1:0] input_channel_q,

    input logic                         issue_valid,
    input logic [ChannelIndexWidth-1:0] issue_channel,
    input logic                         issue_flush,
    input logic                         writeback_valid,
    input logic [ChannelIndexWidth-1:0] writeback_channel,
    input logic                         writeback_flush,
    input logic [        StepWidth-1:0] writeback_advance
);

  logic [NumChannels-1:0] flush_issued;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_issued <= '0;
    end else if (issue_valid) begin
      flush_issued[issue_channel] <= issue_flush;
    end
  end

  a_flush_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(writeback_valid && flush_issued[writeback_channel]) || writeback_flush ||
      writeback_advance == '0);

  // A sample counted but still in the input register is not yet in the fill
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic pending;
    logic [CountWidth-1:0] fill_wide;

    assign pending   = input_valid_q && input_channel_q == ChannelIndexWidth'(ch);
    assign fill_wide = CountWidth'(fill_q[ch]);

    a_fill_tracks_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mode_q[ch] == ModeIdle || overflow_q[ch] ||
        fill_wide == sample_count_q[ch] - cursor_q[ch] - CountWidth'(pending));
  end

endmodule

bind sw_ingest sw_formal_ingest_chk #(
    .NumChannels(NumChannels),
    .FillWidth  (FillWidth)
) u_formal_ingest_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .mode_q           (mode_q),
    .cursor_q         (cursor_q),
    .fill_q           (fill_q),
    .sample_count_q   (sample_count_q),
    .overflow_q       (overflow_q),
    .input_valid_q    (input_valid_q),
    .input_channel_q  (input_channel_q),
    .issue_valid      (issue.valid),
    .issue_channel    (issue.channel),
    .issue_flush      (issue.flush),
    .writeback_valid  (writeback.valid),
    .writeback_channel(writeback.channel),
    .writeback_flush  (writeback.flush),
    .writeback_advance(writeback.step.advance)
);
