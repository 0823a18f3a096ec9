// Timing and carrier recovery context and formats

package sw_demod_pkg;

  import sw_pkg::*;

  localparam int unsigned MuWidth = 16;
  localparam int unsigned PhaseWidth = 16;
  localparam int unsigned InterpWidth = 14;
  localparam int unsigned NumInterp = 5;

  typedef struct packed {
    logic signed [InterpWidth-1:0] q;
    logic signed [InterpWidth-1:0] i;
  } cplx_t;

  // Carrier NCO, 2^NcoWidth is one cycle. The top PhaseWidth bits are carrier.phase.
  localparam int unsigned NcoWidth = FreqWidth;
  localparam int unsigned PhaseFractionWidth = NcoWidth - PhaseWidth;
  localparam int unsigned CordicPhaseWidth = 18;

  // Datapath widths
  localparam int unsigned FarrowWidth = 16;  // interpolant with 2 fraction bits
  localparam int unsigned RailSumWidth = InterpWidth + 1;  // |I| + |Q| of two interpolants
  localparam int unsigned LevelWidth = RailSumWidth + 4;  // averages with 4 fraction bits
  localparam int unsigned ErrorWidth = InterpWidth + 2;
  localparam int unsigned NormErrorWidth = 17;
  localparam int unsigned LockMetricWidth = 22;
  localparam int unsigned MomentCountWidth = 9;
  localparam int unsigned MomentAbsWidth = RailSumWidth + 8;
  localparam int unsigned SquareWidth = 2 * (InterpWidth - 1) + 1;
  localparam int unsigned MomentSquareWidth = SquareWidth + 5;
  localparam int unsigned TimingIntegratorWidth = 24;
  // The count saturates, and a search holds at most to tracked symbol 32,767
  localparam int unsigned SymbolCountWidth = 16;

  // Es/N0 equalizer. A sample is equalized four symbols after it was taken, once the decisions
  // of the other rail's chips up to 3.5 symbols after it are known. Taps 0 to 7 weigh the other
  // rail's chips 3.5 to 0.5 symbols before and 0.5 to 3.5 symbols after the sample, taps 8 to 11
  // the own rail's symbols 2 and 1 before and 1 and 2 after it.
  localparam int unsigned EqualizerDelay = 4;
  localparam int unsigned CrossTaps = 8;
  localparam int unsigned EqualizerTaps = CrossTaps + 4;
  localparam int unsigned TapFraction = 8;
  localparam int unsigned TapWidth = InterpWidth - 2 + TapFraction;
  localparam int unsigned TapShiftMin = 8;
  localparam int unsigned PredictionWidth = TapWidth + 4 - TapFraction;

  typedef logic signed [TapWidth-1:0] tap_t;

  // The taps' seeds and the filter loss are looked up by |f| in 1/128 cycle per symbol, the
  // last entry covering 31/128 and above
  localparam int unsigned OffsetIndexWidth = 5;

  // Loop schedule in tracked symbols. The first symbol sets the NCO quadrant, the phase gear
  // runs without integrator, then the pull-in and settle gears run until the freeze.
  localparam int unsigned PhaseGearSymbols = 16;
  localparam int unsigned PullGearSymbols = 48;
  localparam int unsigned AmplitudeSymbols = 64;
  localparam int unsigned FreezeSamples = CarrierFreezeSymbols * SamplesPerSymbol;
  localparam int unsigned FreezeCountWidth = 16;
  localparam int unsigned EntryGearSymbols = 32;
  localparam int unsigned TrackGearSymbols = 96;
  localparam int unsigned LateTrackGearSymbols = 192;

  // Data evidence before the UW. A symbol whose decisions leave the preamble point adds
  // DataScoreUp, any other takes 1 off, and the loop holds from DataScoreLimit until the UW.
  localparam int unsigned DataScoreWidth = 4;
  localparam int unsigned DataScoreUp = 2;
  localparam int unsigned DataScoreLimit = 8;

  // Decision activity after the UW. Every rail whose decision changes adds LockActivityRise,
  // every symbol takes 1 off, and the lock surplus moves only from LockActivityGate up.
  localparam int unsigned LockActivityWidth = DataScoreWidth + 1;
  localparam int unsigned LockActivityRise = 2;
  localparam int unsigned LockActivityGate = 16;
  // The carrier loop takes a symbol of the recover gear in the track gear below this activity
  localparam int unsigned ConstantActivity = 30;

  // Data evidence before the UW
  typedef struct packed {
    logic [DataScoreWidth-1:0] data_score;
    logic data_seen;
  } preamble_score_t;

  // The data score is dead once the UW is found, so its bits carry the lock activity after it
  typedef union packed {
    preamble_score_t preamble;
    logic [LockActivityWidth-1:0] lock_activity;
  } score_t;

  // Preamble frequency estimate. Symbols 1 to 32 are summed in eight short blocks of 4 and
  // symbols 33 to 96 in four long blocks of 16, each block's angle is taken on the symbol after
  // it, and the estimate is loaded on the symbol after the last block. Symbol 0 stays out
  // because the quadrant turn after it breaks the phase average. The short blocks give the early
  // frequency on symbol 33, at which the estimate's own phase runs from then on.
  localparam int unsigned EstimateStartSymbol = 1;
  localparam int unsigned ShortBlockSymbols = 4;
  localparam int unsigned ShortBlocks = 8;
  localparam int unsigned LongBlockSymbols = 16;
  localparam int unsigned LongBlocks = 4;
  localparam int unsigned EarlySymbol = EstimateStartSymbol + ShortBlocks * ShortBlockSymbols;
  localparam int unsigned EarlyLoadSymbol = EarlySymbol + LongBlockSymbols;
  localparam int unsigned LoadSymbol = EarlySymbol + LongBlocks * LongBlockSymbols;
  localparam int unsigned EstimateSumWidth = InterpWidth + 4;
  localparam int unsigned VectorShift = EstimateSumWidth - FarrowWidth;
  localparam int unsigned AngleWidth = CordicPhaseWidth + 2;
  localparam int unsigned AngleShift = NcoWidth - AngleWidth;
  // The weighted block steps add up to 512 times the estimate, which they hold to 16 FFT bins
  // either way. The early sum is 64 times the early frequency and later holds that frequency.
  localparam int unsigned LagWidth = NcoWidth + 7;
  localparam int unsigned LagShift = 9;
  localparam int unsigned EarlyWidth = NcoWidth + 4;
  localparam int unsigned EarlyShift = 6;
  // The loop takes the early frequency on symbol 49 from 2 FFT bins off
  localparam int unsigned EarlyLoadLimit = 2 ** (NcoWidth - 6);
  localparam int unsigned VectorIndex = NumInterp;
  localparam int unsigned EstimateIndex = NumInterp + 1;

  // Carrier follow while a search holds past its last candidate. Halves of 8 symbols from
  // symbol 305 are summed at the loop NCO, each half's angle and level are taken on the symbol
  // after it, and two halves make a block. A search that missed the load and in which frame sync
  // has seen a data block starts at the first block from symbol 113 instead.
  localparam int unsigned FollowStartSymbol = 305;
  localparam int unsigned FollowBlockSymbols = LongBlockSymbols;
  localparam int unsigned FollowEarlySymbol = LoadSymbol + FollowBlockSymbols;
  localparam int unsigned FollowHalfSymbols = FollowBlockSymbols / 2;
  localparam int unsigned FollowPositionWidth = $clog2(FollowBlockSymbols);
  localparam int unsigned FollowHalfWidth = $clog2(FollowHalfSymbols);
  localparam int unsigned FollowLevelWidth = InterpWidth - 1;
  // Magnitude estimates of a half, each below 1.5 times full scale
  localparam int unsigned FollowMagnitudeWidth = InterpWidth + FollowHalfWidth;

  // Loop gains as left shifts of the normalized error, negative for right shifts
  localparam int PhaseGearKp = 6;
  localparam int PullGearKp = 5;
  localparam int PullGearKi = 0;
  localparam int SettleGearKp = 4;
  localparam int SettleGearKi = -2;
  localparam int EntryGearKp = 6;
  localparam int RecoverGearKp = 6;
  localparam int RecoverGearKi = -2;
  // Recover gear frequency gain for a burst that missed the preamble load
  localparam int LateRecoverKi = -1;
  localparam int TrackGearKp = 3;
  localparam int TrackGearKi = -3;
  localparam int TimingKp = 5;
  localparam int TimingKi = -6;

  // Averages, as right shifts. The amplitude's step shrinks to 1/64 by the hold, so it averages
  // the whole 64-symbol stretch, because the lock floor scales with its noise.
  localparam int unsigned AmplitudeShiftMax = 6;
  localparam int unsigned LockEnergyShift = 5;
  localparam int unsigned LockMetricShift = 7;
  localparam int unsigned MomentShiftMax = 8;

  // Es/N0 when the noise moment is not positive, in 0.25 dB
  localparam int EsN0Ceiling = 160;

  // Preamble moments. The decision samples of tracked symbols 16 to 95 are summed four symbols
  // late, so that the stop test on a UW chip can still keep the chips before it out. They are
  // kept only for a UW found by symbol 320, and they pool with the data moments from a count of
  // 16 on.
  localparam int unsigned PreambleFirst = 16;
  localparam int unsigned PreambleEnd = 96;
  localparam int unsigned PreambleStopFirst = 12;
  localparam int unsigned PreambleUwLimit = 320;
  localparam int unsigned PreambleMin = 16;
  localparam int unsigned PreambleCountWidth = 7;
  localparam int unsigned PreambleSumWidth = InterpWidth + PreambleCountWidth;
  localparam int unsigned PreambleSquareWidth = SquareWidth + PreambleCountWidth;

  typedef struct packed {
    logic stopped;
    logic [PreambleCountWidth-1:0] count;
    logic signed [PreambleSumWidth-1:0] sum_i;
    logic signed [PreambleSumWidth-1:0] sum_q;
    logic [PreambleSquareWidth-1:0] square;
  } preamble_moments_t;

  typedef struct packed {
    logic signed [EstimateSumWidth-1:0] q;
    logic signed [EstimateSumWidth-1:0] i;
  } cplx_estimate_t;

  // Timing loop state kept between symbols
  typedef struct packed {
    logic [MuWidth-1:0] mu;
    logic signed [TimingIntegratorWidth-1:0] integrator;
  } timing_ctx_t;

  // Carrier loop, lock, amplitude and Es/N0 state kept between symbols
  typedef struct packed {
    logic [PhaseWidth-1:0] phase;
    logic [PhaseFractionWidth-1:0] phase_fraction;
    logic signed [FreqWidth-1:0] freq;
    logic signed [FreqWidth-1:0] coarse_freq;
    logic [CountWidth-1:0] detect_count;
    logic locked;
    logic uw_seen;
    logic [SymbolCountWidth-1:0] symbol_count;
    logic [LevelWidth-1:0] amplitude;
    logic [LevelWidth-1:0] lock_energy;
    logic signed [LockMetricWidth-1:0] lock_metric;
    logic [MomentCountWidth-1:0] moment_count;
    logic [MomentAbsWidth-1:0] moment_abs;
    logic [MomentSquareWidth-1:0] moment_square;
    cplx_estimate_t estimate_sum;
    logic [NcoWidth-1:0] estimate_phase;
    logic signed [EarlyWidth-1:0] early;
    logic signed [AngleWidth-1:0] last_angle;
    logic signed [LagWidth-1:0] lag_sum;
    logic signed [InterpWidth-1:0] previous_half_i;
    logic previous_sign_i;
    logic previous_sign_q;
    logic [MomentAbsWidth-1:0] equalized_abs;
    logic [MomentSquareWidth-1:0] equalized_square;
    logic [MomentSquareWidth-1:0] equalized_isi;
    cplx_t [EqualizerDelay-1:0] delayed;
    logic [EqualizerDelay-2:0] past_sign_i;
    logic [EqualizerDelay-1:0] past_sign_q;
    tap_t [EqualizerTaps-1:0] taps;
    score_t score;
    logic loaded;
    preamble_moments_t preamble_moments;
  } carrier_ctx_t;

  // Follow state in the preamble estimate's fields, which are idle past the load. The lag sum
  // holds the half being summed and the first half of the block, the early sum the follow flag
  // and the levels of the last clean block, and the estimate phase the first half's angle in its
  // top bits. The flag sits above the early frequency's bits, where the early sum keeps only a
  // sign copy, and the long preamble blocks clear it, so it reads 0 from the load to the start.
  typedef struct packed {
    logic [FollowMagnitudeWidth-1:0] magnitude;
    logic [FollowLevelWidth-1:0] first_level;
    logic first_clean;
  } follow_half_t;

  typedef struct packed {
    logic following;
    logic [FollowLevelWidth-1:0] previous_min;
    logic [FollowLevelWidth-1:0] previous_max;
    logic reference_valid;
  } follow_block_t;

  localparam int unsigned FollowBlockStateWidth = $bits(follow_block_t);
  // The follow flag's place in the early sum, the top bit of the block state
  localparam logic [EarlyWidth-1:0] FollowFlag = EarlyWidth'(1) << (FollowBlockStateWidth - 1);

  // Symbol after a block of the preamble estimate, which takes that block's angle
  function automatic logic estimate_block_end(input logic [SymbolCountWidth-1:0] count);
    if (count > SymbolCountWidth'(EstimateStartSymbol) && count <= SymbolCountWidth'(EarlySymbol)) begin
      return count[1:0] == 2'(EstimateStartSymbol);
    end
    return count > SymbolCountWidth'(EarlySymbol) && count <= SymbolCountWidth'(LoadSymbol) &&
        count[3:0] == 4'(EarlySymbol);
  endfunction

  // Follow flag of a symbol's context, the top bit of the follow block state, which holds from
  // the start to the UW
  function automatic logic follow_flag(input logic [SymbolCountWidth-1:0] count,
                                       input logic [EarlyWidth-1:0] early);
    return count > SymbolCountWidth'(LoadSymbol) && (early & FollowFlag) != '0;
  endfunction

  // Symbol after a follow half, which takes that half's angle and level
  function automatic logic follow_half_end(input logic [SymbolCountWidth-1:0] count,
                                           input logic [EarlyWidth-1:0] early);
    return follow_flag(count, early) &&
        count[FollowHalfWidth-1:0] == FollowHalfWidth'(FollowStartSymbol);
  endfunction

  // Symbol after a follow block, which ends on its second half
  function automatic logic follow_block_end(input logic [SymbolCountWidth-1:0] count,
                                            input logic [EarlyWidth-1:0] early);
    return follow_flag(count, early) &&
        count[FollowPositionWidth-1:0] == FollowPositionWidth'(FollowStartSymbol);
  endfunction

  // First symbol of the follow, on symbol 305 or, once the search missed the load and frame sync
  // has seen a data block, on a block start from symbol 113 on
  function automatic logic follow_start(input logic [SymbolCountWidth-1:0] count,
                                        input logic [EarlyWidth-1:0] early, input logic loaded,
                                        input logic data_block_seen);
    return !follow_flag(count, early) &&
        count[FollowPositionWidth-1:0] == FollowPositionWidth'(FollowStartSymbol) &&
        (count >= SymbolCountWidth'(FollowStartSymbol) ||
         (count >= SymbolCountWidth'(FollowEarlySymbol) && !loaded && data_block_seen));
  endfunction

  // Signs of the equalizer's regressors for the sample four symbols back, 1 for -1, Q rail in
  // the upper half. The other rail's chips enter the Q rail negated. The Q rail's last chip is
  // the I decision of the present symbol, which only the back end has, so it is left 0 here.
  function automatic logic [2*EqualizerTaps-1:0] regressor_signs(
      input cplx_t [EqualizerDelay-1:0] delayed, input logic [EqualizerDelay-2:0] past_sign_i,
      input logic [EqualizerDelay-1:0] past_sign_q);
    return {
      delayed[1].q[InterpWidth-1],
      delayed[2].q[InterpWidth-1],
      past_sign_q[0],
      past_sign_q[1],
      1'b0,
      !delayed[0].i[InterpWidth-1],
      !delayed[1].i[InterpWidth-1],
      !delayed[2].i[InterpWidth-1],
      !delayed[3].i[InterpWidth-1],
      !past_sign_i[0],
      !past_sign_i[1],
      !past_sign_i[2],
      delayed[1].i[InterpWidth-1],
      delayed[2].i[InterpWidth-1],
      past_sign_i[0],
      past_sign_i[1],
      delayed[0].q[InterpWidth-1],
      delayed[1].q[InterpWidth-1],
      delayed[2].q[InterpWidth-1],
      delayed[3].q[InterpWidth-1],
      past_sign_q[0],
      past_sign_q[1],
      past_sign_q[2],
      past_sign_q[3]
    };
  endfunction

  // Position of the leading one, 0 for a zero input
  function automatic logic [5:0] leading_one(input logic [47:0] value);
    logic [5:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 48; bit_index++) begin
      if (value[bit_index]) begin
        position = 6'(bit_index);
      end
    end
    return position;
  endfunction

endpackage
