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

  // Early UW miss. The search gives up on the last symbol of the sixth block in a row that holds
  // at least 12 decision changes, because a real UW is confirmed well before that.
  localparam int unsigned BlockSymbols = 16;
  localparam int unsigned DataChanges = 12;
  localparam int unsigned DataBlocks = 6;
  localparam int unsigned BlockWidth = $clog2(BlockSymbols);
  localparam int unsigned ChangeWidth = $clog2(2 * BlockSymbols + 1);
  localparam int unsigned RunWidth = $clog2(DataBlocks);
  localparam int unsigned ProgressWidth = 16;
  localparam int unsigned SearchSpareWidth = ProgressWidth - RunWidth - ChangeWidth - 2;

  // Decision statistics of the UW search
  typedef struct packed {
    logic [SearchSpareWidth-1:0] spare;
    logic [RunWidth-1:0] data_blocks;
    logic [ChangeWidth-1:0] changes;
    logic last_i;
    logic last_q;
  } search_t;

  // The search statistics share their bits with the payload count, which is live only after the
  // header
  typedef union packed {
    logic [ProgressWidth-1:0] remaining;
    search_t search;
  } progress_t;

  // Frame sync state kept between symbols
  typedef struct packed {
    fsync_state_e state;
    logic uw_found;
    logic [15:0] symbol_count;
    progress_t progress;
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
    logic signed [FreqWidth-1:0] coarse_freq;
    logic [RateWidth-1:0] sym_rate;
    header_t header;
    logic signed [31:0] freq_hz;
  } fsync_ctx_t;

endpackage
