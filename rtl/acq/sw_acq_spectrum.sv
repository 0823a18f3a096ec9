// Shared spectrum engine. A queued channel starts a frame on the next 128-slot boundary: its
// FFT inputs are read from the input buffer, transformed, and searched for the peak. Frames can
// follow each other on every boundary and results come back in request order.

module sw_acq_spectrum #(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels),
    localparam int unsigned BufferAddrWidth = ChannelIndexWidth + sw_acq_pkg::BinWidth
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               request_valid_i,
    output logic                                               request_ready_o,
    input  logic                   [    ChannelIndexWidth-1:0] request_channel_i,
    input  logic                   [sw_pkg::AcqRangeWidth-1:0] request_range_i,
    output logic                                               buffer_read_o,
    output logic                   [      BufferAddrWidth-1:0] buffer_address_o,
    input  sw_acq_pkg::fft_input_t                             buffer_rdata_i,
    output logic                                               busy_o,
    output logic                                               result_valid_o,
    output logic                   [    ChannelIndexWidth-1:0] result_channel_o,
    output logic                                               result_pass_o,
    output logic signed            [    sw_pkg::FreqWidth-1:0] result_freq_o
);

  import sw_pkg::*;
  import sw_acq_pkg::*;

  localparam int unsigned FramesInFlight = 4;
  localparam int unsigned TagWidth = ChannelIndexWidth + AcqRangeWidth;

  // Frame slots
  logic [BinWidth-1:0] slot;
  logic reading;
  logic [ChannelIndexWidth-1:0] frame_channel;
  logic start_frame;
  logic tag_ready;

  assign request_ready_o = (slot == '1) && tag_ready;
  assign start_frame = request_valid_i && request_ready_o;
  assign buffer_read_o = reading;
  assign buffer_address_o = {frame_channel, slot};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot    <= '0;
      reading <= 1'b0;
    end else begin
      slot <= slot + 1'b1;
      if (slot == '1) begin
        reading <= start_frame;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_frame) begin
      frame_channel <= request_channel_i;
    end
  end

  // FFT input one cycle behind the read
  logic fft_in_valid;
  logic [BinWidth-1:0] fft_in_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fft_in_valid <= 1'b0;
      fft_in_index <= '0;
    end else begin
      fft_in_valid <= reading;
      fft_in_index <= slot;
    end
  end

  logic fft_valid;
  logic [BinWidth-1:0] fft_position;
  logic [BinWidth-1:0] fft_bin;
  logic signed [FftOutWidth-1:0] fft_re;
  logic signed [FftOutWidth-1:0] fft_im;

  sw_acq_fft u_fft (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (fft_in_valid),
      .in_index_i    (fft_in_index),
      .in_re_i       (buffer_rdata_i.i),
      .in_im_i       (buffer_rdata_i.q),
      .out_valid_o   (fft_valid),
      .out_position_o(fft_position),
      .out_bin_o     (fft_bin),
      .out_re_o      (fft_re),
      .out_im_o      (fft_im)
  );

  // Channel and range of the frames in flight
  logic [TagWidth-1:0] tag_head;
  logic tag_valid;
  logic [$clog2(FramesInFlight+1)-1:0] tag_count;

  sw_fifo #(
      .Width(TagWidth),
      .Depth(FramesInFlight)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (start_frame),
      .in_ready_o (tag_ready),
      .in_data_i  ({request_channel_i, request_range_i}),
      .out_valid_o(tag_valid),
      .out_ready_i(fft_valid && (fft_position == '1)),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  logic peak_busy;

  sw_acq_peak #(
      .ChannelIndexWidth(ChannelIndexWidth)
  ) u_peak (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (fft_valid),
      .in_position_i   (fft_position),
      .in_bin_i        (fft_bin),
      .in_re_i         (fft_re),
      .in_im_i         (fft_im),
      .frame_channel_i (tag_head[TagWidth-1:AcqRangeWidth]),
      .frame_range_i   (tag_head[AcqRangeWidth-1:0]),
      .busy_o          (peak_busy),
      .result_valid_o  (result_valid_o),
      .result_channel_o(result_channel_o),
      .result_pass_o   (result_pass_o),
      .result_freq_o   (result_freq_o)
  );

  assign busy_o = tag_valid || peak_busy || (tag_count != '0);

endmodule
