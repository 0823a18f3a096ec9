// Assertions for the Viterbi decoder

module sw_vit_chk
  import sw_pkg::*;
#(
    parameter  int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    // Soft rings and posts
    input logic                   soft_valid,
    input logic [ IndexWidth-1:0] soft_channel,
    input logic [NumChannels-1:0] room,
    input logic                   post_valid,
    input logic [            1:0] post_kind,
    input logic [ IndexWidth-1:0] post_channel,

    // Header results
    input logic [ NumChannels-1:0] header_ready,
    input logic                    header_take,
    input logic [  IndexWidth-1:0] header_take_channel,
    input logic                    done_valid,
    input logic                    done_header,
    input logic [ChannelWidth-1:0] done_channel,
    input logic [ NumChannels-1:0] header_busy,

    // Engines
    input logic                    acs_active,
    input logic                    acs_header,
    input logic [ChannelWidth-1:0] acs_channel,
    input logic                    traceback_active,
    input logic                    traceback_header,
    input logic [ChannelWidth-1:0] traceback_channel,
    input logic                    job_start,
    input logic                    job_header,
    input logic                    job_first,
    input logic [ChannelWidth-1:0] job_channel,
    input logic [ NumChannels-1:0] channel_busy,

    // Decoded bytes
    input logic                     out_valid,
    input logic                     out_ready,
    input logic    [IndexWidth-1:0] out_channel,
    input logic                     out_slot,
    input logic                     out_marker,
    input status_e                  out_status,
    input logic                     out_first,
    input logic                     out_last,
    input logic    [           7:0] out_data,
    input header_t                  out_header
);

  localparam logic [1:0] KindHeader = 2'd0;

  logic [NumChannels-1:0] started_q;

  // Output handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid && !out_ready |=> out_valid &&
                   $stable(
      {out_channel, out_slot, out_marker, out_status, out_first, out_last, out_data, out_header}
  ))
  else $error("decoded beat changed or dropped before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid && out_marker |-> out_last)
  else $error("marker beat without last");

  // Soft rings
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_valid |-> room[soft_channel])
  else $error("soft ring %0d written while full", soft_channel);

  // Header jobs, one per channel, result held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_valid && post_kind == KindHeader |-> !header_busy[post_channel])
  else $error("header posted on channel %0d while its previous header is pending", post_channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid && done_header |-> !header_ready[done_channel[IndexWidth-1:0]])
  else $error("header result of channel %0d overwritten before take", done_channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   header_take |-> header_ready[header_take_channel])
  else $error("header take on channel %0d without a result", header_take_channel);

  // A payload job never runs on a channel whose traceback still reads its survivors
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acs_active && !acs_header && traceback_active && !traceback_header |->
                   acs_channel != traceback_channel)
  else $error("job and traceback of channel %0d overlap", acs_channel);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_start && !job_header |-> channel_busy[job_channel[IndexWidth-1:0]])
  else $error("job of channel %0d started without the channel marked busy", job_channel);

  // Bursts of one channel decode one after the other
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        if (job_start && job_first && job_channel == ChannelWidth'(channel)) begin
          started_q[channel] <= 1'b1;
        end else if (out_valid && out_ready && out_channel == IndexWidth'(channel) && out_last) begin
          started_q[channel] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_start && job_first |-> !started_q[job_channel[IndexWidth-1:0]])
  else $error("second burst of channel %0d started before the first one ended", job_channel);

endmodule

bind sw_viterbi sw_vit_chk #(
    .NumChannels(NumChannels)
) u_vit_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .soft_valid         (soft_ring.valid),
    .soft_channel       (soft_ring.channel),
    .room               (soft_ring.room),
    .post_valid         (post.valid),
    .post_kind          (post.kind),
    .post_channel       (post.channel),
    .header_ready       (header.ready),
    .header_take        (header.take),
    .header_take_channel(header.take_channel),
    .done_valid         (done_valid),
    .done_header        (done_header),
    .done_channel       (done_channel),
    .header_busy        (header_busy),
    .acs_active         (acs_active),
    .acs_header         (acs_header),
    .acs_channel        (acs_channel),
    .traceback_active   (traceback_active),
    .traceback_header   (traceback_header),
    .traceback_channel  (traceback_channel),
    .job_start          (job_valid && job_ready),
    .job_header         (job.is_header),
    .job_first          (!job.is_header && !job.restore),
    .job_channel        (job.channel),
    .channel_busy       (channel_busy),
    .out_valid          (decoded.valid),
    .out_ready          (decoded.ready),
    .out_channel        (decoded.channel),
    .out_slot           (decoded.slot),
    .out_marker         (decoded.marker),
    .out_status         (decoded.status),
    .out_first          (decoded.first),
    .out_last           (decoded.last),
    .out_data           (decoded.data),
    .out_header         (decoded.header)
);
