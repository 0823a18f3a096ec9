// Spreadwing-BDM widths, constants and shared records

// The build file lists define the channel count, so that a unit elaborated as its own top gets
// interfaces of its build rather than of the largest one
`ifndef SW_NUM_CHANNELS
`define SW_NUM_CHANNELS 32
`endif

package sw_pkg;

  // Build limits
  localparam int unsigned MaxChannels = 32;
  localparam int unsigned BuildChannels = `SW_NUM_CHANNELS;
  localparam int unsigned ChannelWidth = 5;
  localparam int unsigned MaxDepth = 8;
  localparam int unsigned DepthWidth = 3;

  // Samples
  localparam int unsigned SampleWidth = 12;
  localparam int unsigned IqWidth = 2 * SampleWidth;
  localparam int unsigned SamplesPerSymbol = 4;
  localparam int unsigned CountWidth = 48;
  localparam int unsigned ToaFracWidth = 4;
  localparam int unsigned ToaWidth = CountWidth + ToaFracWidth;
  localparam int unsigned RingDepth = 256;
  localparam int unsigned RingAddrWidth = 8;
  localparam int unsigned IssueSamples = 8;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned WindowTagWidth = 2;

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } sample_t;

  // Burst format
  localparam int unsigned PreambleSymbols = 256;
  localparam int unsigned UwSymbols = 64;
  localparam int unsigned UwHalfSymbols = 2 * UwSymbols;
  localparam int unsigned NumUwPatterns = 4;
  localparam int unsigned HeaderBits = 32;
  localparam int unsigned CrcWidth = 8;
  localparam int unsigned TailBits = 6;
  localparam int unsigned HeaderInfoBits = HeaderBits + CrcWidth;
  localparam int unsigned HeaderSteps = HeaderInfoBits + TailBits;
  localparam int unsigned HeaderSymbols = HeaderSteps;
  localparam int unsigned MinGuardSymbols = 8;
  localparam logic [CrcWidth-1:0] CrcPoly = 8'h07;
  localparam logic [CrcWidth-1:0] CrcInit = 8'hFF;

  // Detection and acquisition geometry, in symbols from the detection point
  localparam int unsigned EnergyLongShift = 4;
  localparam int unsigned FftStartSymbols = 8;
  localparam int unsigned FftPoints = 128;
  localparam int unsigned TrackStartSymbols = FftStartSymbols + FftPoints;
  localparam int unsigned CarrierFreezeSymbols = 232;
  localparam int unsigned UwSearchSymbols = 448;

  // Pattern bit 127 is the I bit of UW symbol 0, bit 126 its Q bit, a set bit sends -1.
  // Table written by dv/model/gen_uw.py.
  localparam logic [UwHalfSymbols-1:0] UwPattern[NumUwPatterns] = '{
      128'hab21157a2776f66a70887c31234cdbab,
      128'h464fde2cc82c35abc31fc5fc440d9f44,
      128'h33e055da6898e5c16f2c92bbec598335,
      128'h586e4bfc8e815c31253e6a25e37d0ba6
  };

  // Soft decisions, two's complement in [-7, 7], positive for a sent 0
  localparam int unsigned SoftWidth = 4;
  localparam int unsigned SoftRingDepth = 256;
  localparam int unsigned SoftRingAddrWidth = 8;

  typedef struct packed {
    logic signed [SoftWidth-1:0] i;
    logic signed [SoftWidth-1:0] q;
  } soft_t;

  // Inner code
  localparam int unsigned ConstraintLength = 7;
  localparam int unsigned NumStates = 64;
  localparam logic [ConstraintLength-1:0] GenX = 7'o171;
  localparam logic [ConstraintLength-1:0] GenY = 7'o133;

  typedef enum logic [2:0] {
    Rate1_2 = 3'd0,
    Rate2_3 = 3'd1,
    Rate3_4 = 3'd2,
    Rate5_6 = 3'd3,
    Rate7_8 = 3'd4
  } rate_e;

  // Outer code
  localparam int unsigned RsN = 255;
  localparam logic [8:0] GfPoly = 9'h11D;
  localparam int unsigned RsTMax = 16;
  localparam int unsigned SlotWordsPerCodeword = 32;

  typedef enum logic {
    RsT16 = 1'b0,
    RsT8  = 1'b1
  } rs_code_e;

  // Header, transmitted from bit 31
  typedef struct packed {
    rate_e rate;
    rs_code_e rs_code;
    logic [7:0] kprime;
    logic [DepthWidth-1:0] depth_m1;
    logic [16:0] spare;
  } header_t;

  typedef enum logic [1:0] {
    StatusOk        = 2'd0,
    StatusRsFail    = 2'd1,
    StatusHdrFail   = 2'd2,
    StatusTruncated = 2'd3
  } status_e;

  typedef enum logic [1:0] {
    ModeIdle    = 2'd0,
    ModeSearch  = 2'd1,
    ModeAcquire = 2'd2,
    ModeTrack   = 2'd3
  } mode_e;

  // Frequencies in cycles per symbol, 2^FreqWidth is one cycle
  localparam int unsigned FreqWidth = 24;
  localparam int unsigned AcqRangeWidth = 6;
  localparam int unsigned ThresholdWidth = 24;
  localparam int unsigned SymRateWidth = 32;
  localparam int unsigned EsN0Width = 16;

  // Acquisition result that starts tracking
  typedef struct packed {
    logic signed [FreqWidth-1:0] coarse_freq;
    logic [CountWidth-1:0] detect_count;
    logic [1:0] uw_select;
    logic [SymRateWidth-1:0] sym_rate;
  } acq_result_t;

  // One burst's report fields, written once by frame sync
  typedef struct packed {
    logic [ToaWidth-1:0] toa;
    logic signed [31:0] freq_hz;
    logic signed [EsN0Width-1:0] esn0;
    logic [1:0] rotation;
    logic header_ok;
    header_t header;
    status_e status;
  } descriptor_t;

  // Per-codeword outcome in the report, 0xFF marks a failed codeword
  localparam logic [7:0] CodewordFailed = 8'hFF;

  // Channel counters
  typedef enum logic [2:0] {
    EventUwMiss        = 3'd0,
    EventPeakFail      = 3'd1,
    EventDropped       = 3'd2,
    EventWindowDiscard = 3'd3,
    EventDetect        = 3'd4
  } event_e;

endpackage
