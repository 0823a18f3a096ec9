// Viterbi job ownership, and the posts and dequeues the scheduler relies on

module sw_formal_vit_chk
  import sw_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned IndexWidth  = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   post_valid,
    input logic [            1:0] post_kind,
    input logic [ IndexWidth-1:0] post_channel,
    input logic                   dequeue_valid,
    input logic [ IndexWidth-1:0] dequeue_channel,
    input logic [NumChannels-1:0] busy,

    input logic                    job_accept,
    input logic [ChannelWidth-1:0] job_channel,
    input logic                    job_header,
    input logic                    job_region,
    input logic                    job_end_valid,
    input logic [ChannelWidth-1:0] job_end_channel,
    input logic                    job_end_header,
    input logic                    job_end_traceback,
    input logic                    done_valid,
    input logic [ChannelWidth-1:0] done_channel,
    input logic                    done_header,
    input logic                    done_region
);

  localparam logic [1:0] KindHeader = 2'd0;
  localparam logic [1:0] KindBurst = 2'd1;
  localparam logic [1:0] KindMarker = 2'd2;

  // Header survivor regions
  logic [1:0] region_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      region_open <= '0;
    end else begin
      for (int region = 0; region < 2; region++) begin
        if (job_accept && job_header && job_region == region[0]) begin
          region_open[region] <= 1'b1;
        end else if (done_valid && done_header && done_region == region[0]) begin
          region_open[region] <= 1'b0;
        end
      end
    end
  end

  for (genvar region = 0; region < 2; region++) begin : g_region
    a_region_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(job_accept && job_header && job_region == region[0]) || !region_open[region]);
    a_region_done_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(done_valid && done_header && done_region == region[0]) || region_open[region]);
  end

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic post_header;
    logic post_entry;
    logic dequeue;
    logic payload_accept;
    logic header_accept;
    logic payload_end;
    logic payload_done;
    logic header_done;
    logic payload_open;
    logic header_owed;
    logic header_open;
    logic [1:0] entries;

    assign post_header = post_valid && post_kind == KindHeader && post_channel == IndexWidth'(ch);
    assign post_entry = post_valid && (post_kind == KindBurst || post_kind == KindMarker) &&
        post_channel == IndexWidth'(ch);
    assign dequeue = dequeue_valid && dequeue_channel == IndexWidth'(ch);
    assign payload_accept = job_accept && !job_header && job_channel == ChannelWidth'(ch);
    assign header_accept = job_accept && job_header && job_channel == ChannelWidth'(ch);
    assign payload_end = job_end_valid && !job_end_header && job_end_channel == ChannelWidth'(ch);
    assign payload_done = done_valid && !done_header && done_channel == ChannelWidth'(ch);
    assign header_done = done_valid && done_header && done_channel == ChannelWidth'(ch);

    // A payload job stays open through its traceback
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        payload_open <= 1'b0;
        header_owed  <= 1'b0;
        header_open  <= 1'b0;
        entries      <= '0;
      end else begin
        if (payload_accept) begin
          payload_open <= 1'b1;
        end else if ((payload_end && !job_end_traceback) || payload_done) begin
          payload_open <= 1'b0;
        end
        if (post_header) begin
          header_owed <= 1'b1;
        end else if (header_accept) begin
          header_owed <= 1'b0;
        end
        if (header_accept) begin
          header_open <= 1'b1;
        end else if (header_done) begin
          header_open <= 1'b0;
        end
        entries <= entries + 2'(post_entry) - 2'(dequeue);
      end
    end

    a_job_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !payload_accept || !payload_open);
    a_busy_while_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !payload_open || busy[ch]);
    a_payload_done_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(payload_end || payload_done) || payload_open);
    a_header_job_posted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !header_accept || header_owed);
    a_header_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !header_accept || !header_open);
    a_header_done_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !header_done || header_open);

    // Posts and dequeues from the neighbours
    a_header_post_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !post_header || (!header_owed && !header_open));
    a_post_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !post_entry || entries != 2'd2);
    a_dequeue_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !dequeue || (entries != '0 && !busy[ch]));
  end

endmodule

bind sw_vit_scheduler sw_formal_vit_chk #(
    .NumChannels(NumChannels),
    .IndexWidth (IndexWidth)
) u_formal_vit_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .post_valid       (post_valid_i),
    .post_kind        (post_kind_i),
    .post_channel     (post_channel_i),
    .dequeue_valid    (dequeue_valid_i),
    .dequeue_channel  (dequeue_channel_i),
    .busy             (busy_o),
    .job_accept       (job_valid_o && job_ready_i),
    .job_channel      (job_o.channel),
    .job_header       (job_o.is_header),
    .job_region       (job_o.region),
    .job_end_valid    (job_end_valid_i),
    .job_end_channel  (job_end_i.channel),
    .job_end_header   (job_end_i.is_header),
    .job_end_traceback(job_end_i.traceback),
    .done_valid       (done_valid_i),
    .done_channel     (done_channel_i),
    .done_header      (done_header_i),
    .done_region      (done_region_i)
);
