// Acquisition widths, channel state record and FFT twiddles

package sw_acq_pkg;

  import sw_pkg::*;

  // Energy detector
  localparam int unsigned PowerWidth = 2 * SampleWidth;
  localparam int unsigned GroupSumWidth = PowerWidth + 2;
  localparam int unsigned LongFracWidth = 6;
  localparam int unsigned LongWidth = GroupSumWidth - 2 + LongFracWidth;

  // What a step of the acquisition pipeline carries
  typedef enum logic [1:0] {
    StepSample,
    StepControl,
    StepResult
  } step_kind_e;

  // Acquisition window in samples from the detection point
  localparam int unsigned SkipSamples = FftStartSymbols * SamplesPerSymbol;
  localparam int unsigned AcquireSamples = TrackStartSymbols * SamplesPerSymbol;
  localparam int unsigned OffsetWidth = $clog2(AcquireSamples);

  // FFT
  localparam int unsigned FftStages = $clog2(FftPoints);
  localparam int unsigned BinWidth = FftStages;
  localparam int unsigned FftInWidth = SampleWidth + 2;
  localparam int unsigned FftOutWidth = FftInWidth + 1 + FftStages;
  localparam int unsigned TwiddleWidth = 16;
  localparam int unsigned TwiddleFracWidth = 14;
  localparam int unsigned TwiddleEntries = FftPoints / 2;
  localparam int unsigned TwiddleAddrWidth = FftStages - 1;

  // Peak search
  localparam int unsigned BinPowerWidth = 32;
  localparam int unsigned BinRoundShift = FftOutWidth - BinPowerWidth / 2;
  localparam int unsigned PowerSumWidth = BinPowerWidth + FftStages;
  localparam int unsigned QuotientWidth = 12;
  localparam int unsigned DivideWidth = 24;
  localparam int unsigned PeakTestShift = 3;

  typedef struct packed {
    logic signed [FftInWidth-1:0] q;
    logic signed [FftInWidth-1:0] i;
  } fft_input_t;

  localparam int unsigned FftInputBits = $bits(fft_input_t);

  // Two FFT inputs per buffer word, the even bin in the lower half
  typedef struct packed {
    fft_input_t odd;
    fft_input_t even;
  } fft_pair_t;

  localparam int unsigned FftPairBits = 2 * FftInputBits;

  // Per-channel state kept in the state RAM between steps
  typedef struct packed {
    logic [1:0] group_position;
    logic held;
    logic pending;
    logic [GroupSumWidth-1:0] group_sum;
    logic [LongWidth-1:0] long_average;
    logic [OffsetWidth-1:0] offset;
    fft_input_t decimated;
    fft_input_t even_bin;
    logic [CountWidth-1:0] detect_count;
    logic [SymRateWidth-1:0] sym_rate;
    logic [1:0] uw_select;
    logic [AcqRangeWidth-1:0] acq_range;
  } channel_state_t;

  localparam int unsigned ChannelStateBits = $bits(channel_state_t);

  // Twiddles round(16384 cos(2 pi n / 128)) and round(16384 sin(2 pi n / 128))
  localparam logic signed [TwiddleWidth-1:0] TwiddleCos[TwiddleEntries] = '{
      16'sd16384,
      16'sd16364,
      16'sd16305,
      16'sd16207,
      16'sd16069,
      16'sd15893,
      16'sd15679,
      16'sd15426,
      16'sd15137,
      16'sd14811,
      16'sd14449,
      16'sd14053,
      16'sd13623,
      16'sd13160,
      16'sd12665,
      16'sd12140,
      16'sd11585,
      16'sd11003,
      16'sd10394,
      16'sd9760,
      16'sd9102,
      16'sd8423,
      16'sd7723,
      16'sd7005,
      16'sd6270,
      16'sd5520,
      16'sd4756,
      16'sd3981,
      16'sd3196,
      16'sd2404,
      16'sd1606,
      16'sd804,
      16'sd0,
      -16'sd804,
      -16'sd1606,
      -16'sd2404,
      -16'sd3196,
      -16'sd3981,
      -16'sd4756,
      -16'sd5520,
      -16'sd6270,
      -16'sd7005,
      -16'sd7723,
      -16'sd8423,
      -16'sd9102,
      -16'sd9760,
      -16'sd10394,
      -16'sd11003,
      -16'sd11585,
      -16'sd12140,
      -16'sd12665,
      -16'sd13160,
      -16'sd13623,
      -16'sd14053,
      -16'sd14449,
      -16'sd14811,
      -16'sd15137,
      -16'sd15426,
      -16'sd15679,
      -16'sd15893,
      -16'sd16069,
      -16'sd16207,
      -16'sd16305,
      -16'sd16364
  };

  localparam logic signed [TwiddleWidth-1:0] TwiddleSin[TwiddleEntries] = '{
      16'sd0,
      16'sd804,
      16'sd1606,
      16'sd2404,
      16'sd3196,
      16'sd3981,
      16'sd4756,
      16'sd5520,
      16'sd6270,
      16'sd7005,
      16'sd7723,
      16'sd8423,
      16'sd9102,
      16'sd9760,
      16'sd10394,
      16'sd11003,
      16'sd11585,
      16'sd12140,
      16'sd12665,
      16'sd13160,
      16'sd13623,
      16'sd14053,
      16'sd14449,
      16'sd14811,
      16'sd15137,
      16'sd15426,
      16'sd15679,
      16'sd15893,
      16'sd16069,
      16'sd16207,
      16'sd16305,
      16'sd16364,
      16'sd16384,
      16'sd16364,
      16'sd16305,
      16'sd16207,
      16'sd16069,
      16'sd15893,
      16'sd15679,
      16'sd15426,
      16'sd15137,
      16'sd14811,
      16'sd14449,
      16'sd14053,
      16'sd13623,
      16'sd13160,
      16'sd12665,
      16'sd12140,
      16'sd11585,
      16'sd11003,
      16'sd10394,
      16'sd9760,
      16'sd9102,
      16'sd8423,
      16'sd7723,
      16'sd7005,
      16'sd6270,
      16'sd5520,
      16'sd4756,
      16'sd3981,
      16'sd3196,
      16'sd2404,
      16'sd1606,
      16'sd804
  };

endpackage
