// One report leaves per burst taken from the report queue, in the order they were taken

module sw_formal_formatter_chk #(
    parameter int unsigned ChannelIndexWidth = 5
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         take,
    input logic [ChannelIndexWidth-1:0] take_channel,
    input logic                         take_slot,
    input logic                         done,
    input logic [ChannelIndexWidth-1:0] done_channel,
    input logic                         done_slot
);

  // One burst being formatted and the last beat of the one before it in the output queue. The
  // model keeps one entry more, so that a third report would show.
  localparam int unsigned Pending = 2;
  localparam int unsigned Entries = Pending + 1;
  localparam int unsigned PendingWidth = $clog2(Entries + 1);
  localparam int unsigned EntryWidth = ChannelIndexWidth + 1;

  logic [PendingWidth-1:0] pending;
  logic [PendingWidth-1:0] tail;
  logic [Entries-1:0][EntryWidth-1:0] order;

  assign tail = pending - PendingWidth'(done);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending <= '0;
    end else begin
      pending <= pending + PendingWidth'(take) - PendingWidth'(done);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Entries; index++) begin
      if (take && tail == PendingWidth'(index)) begin
        order[index] <= {take_channel, take_slot};
      end else if (done && index < Entries - 1) begin
        order[index] <= order[index+1];
      end
    end
  end

  a_report_was_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done || pending != '0);
  a_report_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done || order[0] == {done_channel, done_slot});
  a_pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending <= PendingWidth'(Pending));

endmodule

bind sw_report_formatter sw_formal_formatter_chk #(
    .ChannelIndexWidth(ChannelIndexWidth)
) u_formal_formatter_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take        (queue_valid_i && queue_ready_o),
    .take_channel(queue_channel_i),
    .take_slot   (queue_slot_i),
    .done        (done_valid_o),
    .done_channel(done_channel_o),
    .done_slot   (done_slot_o)
);
