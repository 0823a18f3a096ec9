// Streaming 128-point FFT from seven radix-2 feedback stages. Input slots carry a free-running
// index and a frame starts at index 0. The bins of a frame leave on 128 consecutive cycles in
// bit-reversed order, and every output slot is labelled with its bin.

module sw_acq_fft (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      in_valid_i,
    input  logic        [   sw_acq_pkg::BinWidth-1:0] in_index_i,
    input  logic signed [ sw_acq_pkg::FftInWidth-1:0] in_re_i,
    input  logic signed [ sw_acq_pkg::FftInWidth-1:0] in_im_i,
    output logic                                      out_valid_o,
    output logic        [   sw_acq_pkg::BinWidth-1:0] out_position_o,
    output logic        [   sw_acq_pkg::BinWidth-1:0] out_bin_o,
    output logic signed [sw_acq_pkg::FftOutWidth-1:0] out_re_o,
    output logic signed [sw_acq_pkg::FftOutWidth-1:0] out_im_o
);

  import sw_pkg::*;
  import sw_acq_pkg::*;

  localparam int unsigned FirstWidth = FftInWidth + 1;

  logic stage_valid[FftStages+1];
  logic [BinWidth-1:0] stage_index[FftStages+1];
  logic signed [FftOutWidth-1:0] stage_re[FftStages+1];
  logic signed [FftOutWidth-1:0] stage_im[FftStages+1];

  assign stage_valid[0] = in_valid_i;
  assign stage_index[0] = in_index_i;
  assign stage_re[0] = FftOutWidth'(in_re_i);
  assign stage_im[0] = FftOutWidth'(in_im_i);

  for (genvar stage = 0; stage < FftStages; stage++) begin : g_stage
    localparam int unsigned InWidth = FirstWidth + stage;

    logic signed [InWidth:0] re;
    logic signed [InWidth:0] im;

    sw_acq_fft_stage #(
        .Delay  ((FftPoints / 2) >> stage),
        .InWidth(InWidth)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (stage_valid[stage]),
        .in_index_i (stage_index[stage]),
        .in_re_i    (stage_re[stage][InWidth-1:0]),
        .in_im_i    (stage_im[stage][InWidth-1:0]),
        .out_valid_o(stage_valid[stage+1]),
        .out_index_o(stage_index[stage+1]),
        .out_re_o   (re),
        .out_im_o   (im)
    );

    assign stage_re[stage+1] = FftOutWidth'(re);
    assign stage_im[stage+1] = FftOutWidth'(im);
  end

  // Each stage delays its block by its own length, so the last output lags by 127 slots
  assign out_valid_o = stage_valid[FftStages];
  assign out_position_o = stage_index[FftStages] + 1'b1;
  assign out_re_o = stage_re[FftStages];
  assign out_im_o = stage_im[FftStages];

  always_comb begin
    for (int bit_index = 0; bit_index < BinWidth; bit_index++) begin
      out_bin_o[bit_index] = out_position_o[BinWidth-1-bit_index];
    end
  end

endmodule
