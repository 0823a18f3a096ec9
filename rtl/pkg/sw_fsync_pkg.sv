// Frame sync context and formats

package sw_fsync_pkg;

  import sw_pkg::*;

  typedef enum logic [2:0] {
    FsPreamble = 3'd0,
    FsHeader   = 3'd1,
    FsWaitHead = 3'd2,
    FsPayload  = 3'd3,
    FsFinal    = 3'd4,
    FsDrain    = 3'd5
  } fsync_state_e;

  // UW window, one RAM per timing phase, positions are symbol numbers modulo 64
  localparam int unsigned NumPhases = 4;
  localparam int unsigned WindowWords = 4;
  localparam int unsigned WordSlots = UwSymbols / WindowWords;
  localparam int unsigned WindowSoftWidth = 6;
  localparam int unsigned SlotWidth = 2 * WindowSoftWidth;
  localparam int unsigned WordWidth = WordSlots * SlotWidth;
  localparam int unsigned PositionWidth = $clog2(UwSymbols);

  // Correlation metrics, 128 terms of at most 31
  localparam int unsigned MetricWidth = 13;
  localparam int unsigned MagnitudeWidth = MetricWidth - 1;
  localparam int unsigned SignalLevelWidth = 16;

  // Metrics of the last visits, by sample offset. Symbol alignment from 7 samples before the
  // visit, half-symbol alignment from 5 before.
  localparam int unsigned SymbolHistory = 2 * NumPhases - 1;
  localparam int unsigned HalfHistory = NumPhases + 1;

  typedef logic signed [MetricWidth-1:0] metric_t;

  // First-half symbol metrics of phases 2 and 3 of the last visit
  localparam int unsigned FirstHistory = 2;
  localparam int unsigned FirstHalfSymbols = UwSymbols / 2;

  // Search geometry in symbols from the start of tracking
  localparam int unsigned FirstCandidate = UwSymbols;
  localparam int unsigned LastCandidate = UwSearchSymbols - TrackStartSymbols - 1;
  localparam int unsigned LevelSymbols = CarrierFreezeSymbols - TrackStartSymbols;
  localparam int unsigned SearchLag = 5;

  // Timing arithmetic in 1/256 sample
  localparam int unsigned SubWidth = 8;
  localparam int unsigned DeltaWidth = 10;
  localparam int unsigned QuotientWidth = 6;

  // Residual carrier angle, vectoring CORDIC
  localparam int unsigned AngleIterations = 12;

  // Report frequency uses this many bits of the symbol rate
  localparam int unsigned RateWidth = 20;

  // Early UW miss. A block of 16 search symbols is data when twice |S_I| + |S_Q| of its soft
  // sums is below the sum of its soft magnitudes M, which no carrier meets at any phase, and a
  // carrier block when four times |S_I| + |S_Q| reaches 3 M. Blocks in between neither count nor
  // break a run. The search gives up on the sixth data block without a carrier block among them.
  // Once two data blocks have been seen it also gives up on the third non-data block in a row, or
  // on the second when one of the two is a carrier block. No block inside a UW reads as a carrier
  // block, and three blocks after two that hold UW chips reach past the confirming symbol.
  localparam int unsigned BlockSymbols = 16;
  localparam int unsigned DataBlocks = 6;
  localparam int unsigned SeenBlocks = 2;
  localparam int unsigned CarrierQuietBlocks = 2;
  localparam int unsigned QuietBlocks = 3;
  localparam int unsigned DecisionLimit = 2 ** (SoftWidth - 1) - 1;
  localparam int unsigned BlockWidth = $clog2(BlockSymbols);
  localparam int unsigned BlockSumWidth = $clog2(BlockSymbols * DecisionLimit + 1) + 1;
  localparam int unsigned AbsoluteSumWidth = $clog2(2 * BlockSymbols * DecisionLimit + 1);
  localparam int unsigned RunWidth = $clog2(DataBlocks);
  localparam int unsigned SeenWidth = $clog2(SeenBlocks + 1);
  localparam int unsigned QuietWidth = $clog2(QuietBlocks + 1);

  // Past the last candidate a search goes on while a carrier block ended within HoldSymbols, so a
  // preamble that continues a carrier still meets its UW. Symbols since the last carrier block
  // saturate above the hold, and a search never holds past SearchSymbolsMax tracked symbols.
  localparam int unsigned HoldSymbols = 112;
  localparam int unsigned SinceWidth = $clog2(HoldSymbols + 2);
  localparam int unsigned SearchSymbolsMax = 2 ** 15 - 1;

  typedef struct packed {
    logic [SeenWidth-1:0] data_seen;
    logic [QuietWidth-1:0] quiet;
    logic quiet_carrier;
    logic [SinceWidth-1:0] since_carrier;
  } block_state_t;

  // Payload count and report frequency, both written when the header passes
  typedef struct packed {
    logic [15:0] remaining;
    logic signed [31:0] freq_hz;
  } payload_t;

  // Preamble reference for the reported UW rotation. The phase keeps
  // the top ReferenceWidth bits of a 16-bit phase. Its weight halves with every symbol taken, down
  // to 2^-ReferenceShiftLimit, and the count saturates there. The score is the loop's data score
  // in our own frame, and once it closes the reference its bits count every eighth symbol instead.
  // Near symbols are taken while the score is at most ReferenceTakeScore.
  localparam int unsigned ReferenceWidth = 13;
  localparam int unsigned ReferenceShiftLimit = 3;
  localparam int unsigned ReferenceCountWidth = ReferenceShiftLimit;
  localparam int unsigned ReferenceScoreWidth = 4;
  localparam int unsigned ReferenceScoreUp = 2;
  localparam int unsigned ReferenceCloseScore = 8;
  localparam int unsigned ReferenceAgeShift = 3;
  localparam int unsigned ReferenceStaleAge = 9;
  localparam int unsigned ReferenceRestartSymbol = 16;
  localparam int unsigned ReferenceTakeScore = 4;

  typedef struct packed {
    logic [ReferenceWidth-1:0] phase;
    logic [ReferenceCountWidth-1:0] count;
    logic [ReferenceScoreWidth-1:0] score;
    logic closed;
  } reference_t;

  // Block angle of a clean follow block, on the symbol after it, in the reference's own scale
  // (2^ReferenceWidth per cycle). The reference restarts from it at full weight.
  typedef struct packed {
    logic valid;
    logic [ReferenceWidth-1:0] angle;
  } reference_seed_t;

  // Soft block sums of the UW search and the preamble reference, together the width of payload_t
  typedef struct packed {
    reference_t preamble;
    logic [RunWidth-1:0] data_blocks;
    logic signed [BlockSumWidth-1:0] sum_i;
    logic signed [BlockSumWidth-1:0] sum_q;
    logic [AbsoluteSumWidth-1:0] absolute_sum;
  } search_t;

  // Nothing reads the payload view before the header passes, and the search view is dead after
  // the UW, so the two share their bits
  typedef union packed {
    payload_t payload;
    search_t  search;
  } progress_t;

  // Frame sync state kept between symbols
  typedef struct packed {
    fsync_state_e state;
    logic uw_found;
    logic [15:0] symbol_count;
    progress_t progress;
    block_state_t blocks;
    logic slot;
    logic [1:0] uw_select;
    logic [2:0] fetch_offset;
    logic [SignalLevelWidth-1:0] level;
    logic signed [WindowSoftWidth-1:0] carry_soft;
    logic [MagnitudeWidth-1:0] peak_magnitude;
    logic [1:0] peak_phase;
    logic peak_half;
    logic peak_negative;
    metric_t [SymbolHistory-1:0] symbol_history;
    metric_t [HalfHistory-1:0] half_history;
    metric_t first_m;
    metric_t first_y;
    metric_t [FirstHistory-1:0] first_history;
    logic [ToaWidth-1:0] toa;
    logic [1:0] rotation;
    reference_t narrow_reference;
    logic signed [FreqWidth-1:0] coarse_freq;
    logic [RateWidth-1:0] sym_rate;
    header_t header;
  } fsync_ctx_t;

endpackage
