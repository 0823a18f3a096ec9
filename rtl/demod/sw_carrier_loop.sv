// Decision-directed OQPSK Costas loop with a proportional-integral filter in power-of-two
// gears, on the known preamble symbols until the UW. A frequency estimate from short and then
// long preamble blocks, summed at the estimate's own phase and unwrapped from block to block, is
// loaded with a matching phase early in the hold. A late detection holds the loop from the first
// UW chip instead. After the UW a detector that uses only the rail transitions pulls in large
// phase errors before the plain one takes over, for longer and with a wider integrator when the
// load was missed. While the search holds past its last candidate, the loop follows the carrier
// it holds on from one 16-symbol block to the next, each block judged by its two 8-symbol halves.
// A search that missed the load after a data block starts following from symbol 113. Each step
// between two blocks also restarts the amplitude from their four half levels.

module sw_carrier_loop
  import sw_pkg::*;
  import sw_demod_pkg::*;
  import sw_fsync_pkg::ReferenceWidth;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  logic        [         NcoWidth-1:0] phase_tau_i,
    input  logic signed [        FreqWidth-1:0] freq_i,
    input  logic        [       LevelWidth-1:0] amplitude_i,
    input  logic        [ SymbolCountWidth-1:0] symbol_count_i,
    input  logic        [ MomentCountWidth-1:0] track_count_i,
    input  logic        [ FreezeCountWidth-1:0] since_detect_i,
    input  logic                                uw_found_i,
    input  logic                                uw_seen_i,
    input  logic                                data_block_seen_i,
    input  logic        [LockActivityWidth-1:0] activity_i,
    input  logic        [   DataScoreWidth-1:0] data_score_i,
    input  logic                                data_seen_i,
    output logic        [   DataScoreWidth-1:0] data_score_o,
    output logic                                data_seen_o,
    input  logic                                loaded_i,
    output logic                                loaded_o,
    output logic        [         NcoWidth-1:0] phase_o,
    output logic signed [        FreqWidth-1:0] freq_o,

    input  logic signed    [    AngleWidth-1:0] block_angle_i,
    input  logic signed    [   InterpWidth-1:0] block_level_i,
    input  cplx_t                               estimate_point_i,
    input  logic           [      NcoWidth-1:0] estimate_tau_i,
    input  logic           [      NcoWidth-1:0] estimate_phase_i,
    input  cplx_estimate_t                      estimate_sum_i,
    input  logic signed    [    EarlyWidth-1:0] early_i,
    input  logic signed    [    AngleWidth-1:0] last_angle_i,
    input  logic signed    [      LagWidth-1:0] lag_sum_i,
    output cplx_estimate_t                      estimate_sum_o,
    output logic           [      NcoWidth-1:0] estimate_phase_o,
    output logic signed    [    EarlyWidth-1:0] early_o,
    output logic signed    [    AngleWidth-1:0] last_angle_o,
    output logic signed    [      LagWidth-1:0] lag_sum_o,
    output logic                                seed_valid_o,
    output logic           [ReferenceWidth-1:0] seed_angle_o,
    output logic                                early_load_o,
    output logic                                level_restart_o,
    output logic           [    LevelWidth-1:0] restart_amplitude_o,

    input  logic signed [InterpWidth-1:0] previous_half_i_i,
    input  logic                          previous_sign_i_i,
    input  logic                          previous_sign_q_i,
    output logic signed [InterpWidth-1:0] previous_half_i_o,
    output logic                          previous_sign_i_o,
    output logic                          previous_sign_q_o
);

  localparam int unsigned ShiftedWidth = ErrorWidth + 16;
  localparam int signed NormMax = 2 ** (NormErrorWidth - 1) - 1;
  localparam logic signed [FreqWidth-1:0] FreqMax = {1'b0, {(FreqWidth - 1) {1'b1}}};

  typedef enum logic [3:0] {
    GearInit,
    GearPhase,
    GearPull,
    GearSettle,
    GearLoad,
    GearHold,
    GearEntry,
    GearRecover,
    GearTrack
  } gear_e;

  localparam int unsigned LoadStages = 5;
  localparam int unsigned SeedShift = AngleWidth - ReferenceWidth;
  localparam logic [AngleWidth-1:0] SeedRound = AngleWidth'(1) << (SeedShift - 1);
  localparam logic [ReferenceWidth-1:0] LoadSeed = ReferenceWidth'(1) << (ReferenceWidth - 3);
  // Preamble point at 45 degrees
  localparam logic [NcoWidth-1:0] EighthCycle = NcoWidth'(1) << (NcoWidth - 3);
  // The limit must be signed, because a compare with an unsigned one is unsigned and took the
  // early frequency at any offset
  localparam logic signed [FreqWidth-1:0] EarlyLoadFreq = FreqWidth'(EarlyLoadLimit);

  logic [LoadStages-1:0] valid;
  gear_e gear[LoadStages];
  logic signed [ErrorWidth-1:0] error;
  logic [5:0] level_msb;
  logic [1:0] quadrant[2];
  logic signed [NormErrorWidth-1:0] norm_error;

  logic in_block;
  logic block_end;
  logic lag_start;
  logic early_end;
  logic early_far;
  logic signed [FreqWidth-1:0] early_freq;
  logic signed [LagWidth-1:0] early_step;
  logic signed [AngleWidth-1:0] angle_step;
  logic signed [AngleWidth-1:0] mid_angle;
  logic signed [LagWidth-1:0] block_lag;
  // Weighted a stage ahead of the lag sum, which otherwise missed 575 MHz behind the record FIFO
  logic signed [LagWidth-1:0] lag_step;
  logic [NcoWidth-1:0] lag_scaled;
  logic [NcoWidth-1:0] lag_fine;
  logic [NcoWidth-1:0] turn_offset;
  logic [NcoWidth-1:0] early_turn;
  logic [NcoWidth-1:0] turn_base;
  logic [NcoWidth-1:0] turn_partial;
  logic [NcoWidth-1:0] turn;
  logic signed [FreqWidth-1:0] estimate;
  logic [LevelWidth-1:0] clean_level;
  logic block_clean;
  logic off_preamble;

  localparam int unsigned FollowStepWidth = AngleWidth + 2;

  logic in_follow;
  logic following;
  logic starting;
  logic follow_active;
  logic follow_restart;
  logic sum_hold;
  logic sum_follow;
  logic sum_restart;
  logic half_end;
  logic first_half_end;
  logic follow_end;
  follow_half_t half_state;
  follow_half_t half_next;
  follow_block_t block_state;
  follow_block_t block_next;
  logic signed [AngleWidth-1:0] first_angle;
  logic [InterpWidth-1:0] rail_i;
  logic [InterpWidth-1:0] rail_q;
  logic [InterpWidth-1:0] rail_larger;
  logic [InterpWidth-1:0] rail_smaller;
  logic [FollowMagnitudeWidth-1:0] point_magnitude;
  logic [FollowLevelWidth-1:0] magnitude_level;
  logic [LevelWidth-1:0] floor_level;
  logic [FollowLevelWidth-1:0] half_level;
  logic half_clean;
  logic [FollowLevelWidth-1:0] first_fraction;
  logic [FollowLevelWidth-1:0] second_fraction;
  logic [FollowLevelWidth-1:0] previous_fraction;
  logic second_larger;
  logic second_even;
  logic second_above_previous;
  logic first_above_previous;
  logic previous_above_first;
  logic follow_clean;
  logic four_even;
  logic signed [AngleWidth-1:0] angle_offset;
  logic signed [AngleWidth-1:0] turn_halves;
  logic signed [AngleWidth-1:0] follow_angle;
  logic signed [AngleWidth-1:0] residual;
  logic signed [FollowStepWidth-1:0] follow_step;
  logic follow_update;
  logic [FollowLevelWidth:0] previous_pair;
  logic [FollowLevelWidth+1:0] level_total;
  logic [LevelWidth-1:0] restart_partial;
  logic [LevelWidth-1:0] restart_eighth;
  logic early_load;
  logic jump;
  logic signed [FreqWidth-1:0] jump_freq;

  assign off_preamble = measure.interp[1].i[InterpWidth-1] || measure.interp[3].q[InterpWidth-1];

  // Loop gear from the symbol's place in the burst
  function automatic gear_e select_gear();
    if (uw_found_i) begin
      if (track_count_i < MomentCountWidth'(EntryGearSymbols)) begin
        return GearEntry;
      end
      // A constant stretch gives the transition detector only noise flips, whose terms push the
      // phase away from the point, so the plain detector holds it there at the settled gains
      if (activity_i < LockActivityWidth'(ConstantActivity)) begin
        return GearTrack;
      end
      if (loaded_i) begin
        return (track_count_i < MomentCountWidth'(TrackGearSymbols)) ? GearRecover : GearTrack;
      end
      return (track_count_i < MomentCountWidth'(LateTrackGearSymbols)) ? GearRecover : GearTrack;
    end else if (symbol_count_i == SymbolCountWidth'(LoadSymbol)) begin
      return GearLoad;
    end else if (data_seen_i || since_detect_i >= FreezeCountWidth'(FreezeSamples) || in_follow) begin
      return GearHold;
    end else if (symbol_count_i >= SymbolCountWidth'(PhaseGearSymbols) &&
                 (off_preamble || data_score_i != '0)) begin
      return GearHold;
    end else if (symbol_count_i == '0) begin
      return GearInit;
    end else if (symbol_count_i < SymbolCountWidth'(PhaseGearSymbols)) begin
      return GearPhase;
    end else if (symbol_count_i < SymbolCountWidth'(PullGearSymbols)) begin
      return GearPull;
    end
    return GearSettle;
  endfunction

  // Error from the rail transitions only. Where a rail changes sign its sample half a symbol
  // off the peak carries no symbol of its own, so the other rail's decision stays right up to
  // 90 degrees and the detector keeps pulling where the plain one fades near 40 degrees. The
  // I rail half a symbol after tau waits a symbol for the next I decision. The first symbol
  // after the UW has no usable history, because frame sync has just turned the NCO.
  function automatic logic signed [ErrorWidth-1:0] transition_error(input cplx_t tau,
                                                                    input logic half_sign_q);
    logic signed [ErrorWidth-1:0] q_term;
    logic signed [ErrorWidth-1:0] i_term;
    q_term = '0;
    i_term = '0;
    if (uw_seen_i && (previous_sign_q_i != half_sign_q)) begin
      q_term = tau.i[InterpWidth-1] ? -ErrorWidth'(tau.q) : ErrorWidth'(tau.q);
    end
    if (uw_seen_i && (previous_sign_i_i != tau.i[InterpWidth-1])) begin
      i_term = previous_sign_q_i ? -ErrorWidth'(previous_half_i_i) : ErrorWidth'(previous_half_i_i);
    end
    return q_term - i_term;
  endfunction

  // Phase error
  always_ff @(posedge clk_i) begin
    cplx_t tau;
    cplx_t half;
    tau  = measure.interp[1];
    half = measure.interp[3];
    if (measure.valid) begin
      gear[0] <= select_gear();
      if (select_gear() inside {GearEntry, GearRecover}) begin
        error <= transition_error(tau, half.q[InterpWidth-1]);
      end else if (uw_found_i) begin
        error <= (tau.i[InterpWidth-1] ? -ErrorWidth'(tau.q) : ErrorWidth'(tau.q)) -
            (half.q[InterpWidth-1] ? -ErrorWidth'(half.i) : ErrorWidth'(half.i));
      end else begin
        error <= ErrorWidth'(tau.q) - ErrorWidth'(half.i);
      end
      quadrant[0] <= {tau.q[InterpWidth-1], tau.i[InterpWidth-1] ^ tau.q[InterpWidth-1]};
      level_msb   <= leading_one(48'(amplitude_i));
    end
  end

  // Normalize to the amplitude, which is 2A with four fraction bits
  always_ff @(posedge clk_i) begin
    logic signed [ShiftedWidth-1:0] shifted;
    shifted = (ShiftedWidth'(error) <<< 16) >>> level_msb;
    if (shifted > ShiftedWidth'(NormMax)) begin
      norm_error <= NormErrorWidth'(NormMax);
    end else if (shifted < -ShiftedWidth'(NormMax)) begin
      norm_error <= -NormErrorWidth'(NormMax);
    end else begin
      norm_error <= NormErrorWidth'(shifted);
    end
    quadrant[1] <= quadrant[0];
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 1; stage < LoadStages; stage++) begin
      gear[stage] <= gear[stage-1];
    end
  end

  // Gain by shift, left for a positive amount
  function automatic logic signed [NcoWidth-1:0] gain(input logic signed [NormErrorWidth-1:0] value,
                                                      input int amount);
    if (amount >= 0) begin
      return NcoWidth'(value) <<< amount;
    end
    return NcoWidth'(value) >>> (-amount);
  endfunction

  function automatic logic signed [FreqWidth-1:0] add_saturate(
      input logic signed [FreqWidth-1:0] value, input logic signed [FreqWidth-1:0] step);
    logic signed [FreqWidth:0] sum;
    sum = (FreqWidth + 1)'(value) + (FreqWidth + 1)'(step);

    // Overflow from the top bits, not by compares after the add, to keep the port path short.
    // The one in-range sum below -FreqMax is the most negative value, caught by its zero tail.
    if (!sum[FreqWidth] && sum[FreqWidth-1]) begin
      return FreqMax;
    end else if (sum[FreqWidth] && (!sum[FreqWidth-1] || sum[FreqWidth-2:0] == '0)) begin
      return -FreqMax;
    end
    return FreqWidth'(sum);
  endfunction

  // Phase step of the gear
  function automatic logic signed [NcoWidth-1:0] phase_step(input gear_e mode,
                                                            input logic [1:0] turns);
    unique case (mode)
      GearInit: return {turns, (NcoWidth - 2)'(0)};
      GearPhase: return gain(norm_error, PhaseGearKp);
      GearPull: return gain(norm_error, PullGearKp);
      GearSettle: return gain(norm_error, SettleGearKp);
      GearEntry: return gain(norm_error, EntryGearKp);
      GearRecover: return gain(norm_error, RecoverGearKp);
      GearTrack: return gain(norm_error, TrackGearKp);
      default: return '0;
    endcase
  endfunction

  // Filter and NCO update, and the estimate's phase turn three stages later
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      loaded_o <= loaded_i;
      phase_o  <= phase_tau_i + phase_step(gear[1], quadrant[1]);
      unique case (gear[1])
        GearPull: freq_o <= add_saturate(freq_i, gain(norm_error, PullGearKi));
        GearSettle: freq_o <= add_saturate(freq_i, gain(norm_error, SettleGearKi));
        GearRecover:
        freq_o <= add_saturate(freq_i, gain(norm_error, loaded_i ? RecoverGearKi : LateRecoverKi));
        GearTrack: freq_o <= add_saturate(freq_i, gain(norm_error, TrackGearKi));
        default: freq_o <= freq_i;
      endcase
    end else if (valid[LoadStages-1] && gear[LoadStages-1] == GearLoad && block_clean) begin
      phase_o  <= phase_tau_i + turn;
      freq_o   <= estimate;
      loaded_o <= 1'b1;
    end else if (valid[LoadStages-1] && jump) begin
      freq_o <= jump_freq;
    end
  end

  // Data score. A late detection runs the loop into the UW before the hold at D + 928, where
  // the known preamble symbols are wrong. From symbol 16 a symbol off the preamble point, or
  // one after it while the score is up, holds the loop, and data_seen holds it until the UW.
  always_ff @(posedge clk_i) begin
    if (measure.valid) begin
      if (uw_found_i || symbol_count_i < SymbolCountWidth'(PhaseGearSymbols)) begin
        data_score_o <= data_score_i;
      end else if (off_preamble) begin
        data_score_o <= (data_score_i > DataScoreWidth'(2 ** DataScoreWidth - 1 - DataScoreUp)) ?
            '1 : data_score_i + DataScoreWidth'(DataScoreUp);
      end else begin
        data_score_o <= (data_score_i == '0) ? '0 : data_score_i - 1'b1;
      end
      data_seen_o <= data_seen_i || (!uw_found_i && data_score_i >= DataScoreWidth'(DataScoreLimit));
    end
  end

  // Decisions kept for the next symbol
  always_ff @(posedge clk_i) begin
    if (measure.valid) begin
      previous_half_i_o <= measure.interp[3].i;
      previous_sign_i_o <= measure.interp[1].i[InterpWidth-1];
      previous_sign_q_o <= measure.interp[3].q[InterpWidth-1];
    end
  end

  // Estimate blocks
  assign in_block = symbol_count_i >= SymbolCountWidth'(EstimateStartSymbol) &&
      symbol_count_i < SymbolCountWidth'(LoadSymbol);
  assign block_end = !uw_found_i && estimate_block_end(symbol_count_i);
  assign lag_start = symbol_count_i == SymbolCountWidth'(EstimateStartSymbol + ShortBlockSymbols);
  assign early_end = symbol_count_i == SymbolCountWidth'(EarlySymbol);
  assign early_freq = FreqWidth'(early_i);
  assign early_far = early_freq >= EarlyLoadFreq || early_freq <= -EarlyLoadFreq;
  assign early_load = early_far && block_clean && !uw_found_i &&
      symbol_count_i == SymbolCountWidth'(EarlyLoadSymbol);

  // Follow halves and blocks
  assign following = follow_flag(symbol_count_i, early_i);
  assign starting = !uw_found_i && follow_start(
      symbol_count_i, early_i, loaded_i, data_block_seen_i
  );
  assign in_follow = following || starting;
  assign follow_active = in_follow && !uw_found_i;
  assign follow_restart = symbol_count_i[FollowHalfWidth-1:0] == FollowHalfWidth'(FollowStartSymbol);
  assign half_end = !uw_found_i && follow_half_end(symbol_count_i, early_i);
  assign follow_end = !uw_found_i && follow_block_end(symbol_count_i, early_i);
  assign first_half_end = half_end && !follow_end;
  assign half_state = follow_half_t'(lag_sum_i);
  assign block_state = follow_block_t'(early_i[FollowBlockStateWidth-1:0]);
  assign first_angle = estimate_phase_i[NcoWidth-1-:AngleWidth];

  // Block sum controls, registered so that only the point select stands before the adder
  always_ff @(posedge clk_i) begin
    if (valid[0]) begin
      sum_hold <= uw_found_i || !(in_block || in_follow);
      sum_follow <= in_follow;
      sum_restart <= in_follow ? follow_restart : block_end;
    end
  end

  // The point at tau turned by the estimate's own phase arrives a cycle after the block angle.
  // A follow block sums the point at tau as the loop NCO turned it instead.
  always_ff @(posedge clk_i) begin
    cplx_t point;
    point = sum_follow ? measure.interp[1] : estimate_point_i;
    if (valid[1]) begin
      if (sum_hold) begin
        estimate_sum_o <= estimate_sum_i;
      end else if (sum_restart) begin
        estimate_sum_o.i <= EstimateSumWidth'(point.i);
        estimate_sum_o.q <= EstimateSumWidth'(point.q);
      end else begin
        estimate_sum_o.i <= estimate_sum_i.i + EstimateSumWidth'(point.i);
        estimate_sum_o.q <= estimate_sum_i.q + EstimateSumWidth'(point.q);
      end
    end
  end

  // The estimate's phase runs at the early frequency from symbol 33, so a long block's phase
  // against the coarse NCO is its angle plus the early frequency times its centre's distance
  // from symbol 33 (7.5 symbols for the first and 16 more for each next one)
  function automatic logic signed [LagWidth-1:0] early_turns(
      input logic [SymbolCountWidth-1:0] count, input logic signed [FreqWidth-1:0] freq);
    if (count == SymbolCountWidth'(EarlyLoadSymbol)) begin
      return (LagWidth'(freq) <<< 3) - (LagWidth'(freq) >>> 1);
    end else if (count > SymbolCountWidth'(EarlyLoadSymbol)) begin
      return LagWidth'(freq) <<< 4;
    end
    return '0;
  endfunction

  // Step weights. The lag sum ends as 4 times the phases of the two last blocks minus those of
  // the eight short ones, and the early sum as the phases of the four last short blocks minus
  // those of the four first.
  function automatic logic signed [LagWidth-1:0] lag_weighted(
      input logic [SymbolCountWidth-1:0] count, input logic signed [LagWidth-1:0] step);
    unique case (count)
      SymbolCountWidth'(9): return step;
      SymbolCountWidth'(13): return step <<< 1;
      SymbolCountWidth'(17): return (step <<< 2) - step;
      SymbolCountWidth'(21): return step <<< 2;
      SymbolCountWidth'(25): return (step <<< 2) + step;
      SymbolCountWidth'(29): return (step <<< 3) - (step <<< 1);
      SymbolCountWidth'(33): return (step <<< 3) - step;
      SymbolCountWidth'(LoadSymbol): return step <<< 2;
      default: return step <<< 3;
    endcase
  endfunction

  function automatic logic signed [EarlyWidth-1:0] early_weighted(
      input logic [SymbolCountWidth-1:0] count, input logic signed [EarlyWidth-1:0] value);
    unique case (count)
      SymbolCountWidth'(13), SymbolCountWidth'(29): return value <<< 1;
      SymbolCountWidth'(17), SymbolCountWidth'(25): return (value <<< 1) + value;
      SymbolCountWidth'(21): return value <<< 2;
      default: return value;
    endcase
  endfunction

  // Phase step from the last block, with the angle step wrapped to half a cycle either way
  always_ff @(posedge clk_i) begin
    if (valid[0]) begin
      angle_step  <= block_angle_i - last_angle_i;
      early_step  <= early_turns(symbol_count_i, early_freq);
      turn_offset <= estimate_tau_i - phase_tau_i - EighthCycle;
      early_turn  <= (NcoWidth'(early_freq) <<< 4) + NcoWidth'(early_freq >>> 1);
      lag_scaled  <= NcoWidth'(lag_sum_i >>> 5) + NcoWidth'(lag_sum_i >>> 10);
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [LagWidth-1:0] step;
    if (valid[1]) begin
      step = (LagWidth'(angle_step) <<< AngleShift) + early_step;
      block_lag <= step;
      lag_step <= lag_weighted(symbol_count_i, step);
      mid_angle <= last_angle_i + (angle_step >>> 1);
      turn_base <= turn_offset + lag_scaled - early_turn;
      last_angle_o <= block_end ? block_angle_i : last_angle_i;
    end else if (valid[3] && follow_end) begin
      last_angle_o <= follow_angle + (follow_update ? AngleWidth'(follow_step >>> 2) : '0);
    end
  end

  // The early sum becomes the early frequency on symbol 33, and the long blocks after it clear
  // the follow flag
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      if (follow_active) begin
        lag_sum_o <= LagWidth'(half_next);
        early_o   <= EarlyWidth'(block_next);
      end else if (!block_end) begin
        lag_sum_o <= lag_sum_i;
        early_o   <= early_i;
      end else if (lag_start) begin
        lag_sum_o <= '0;
        early_o   <= '0;
      end else begin
        lag_sum_o <= lag_sum_i + lag_step;
        if (early_end) begin
          early_o <= (early_i + EarlyWidth'(block_lag)) >>> EarlyShift;
        end else if (symbol_count_i < SymbolCountWidth'(EarlySymbol)) begin
          early_o <= early_i + early_weighted(symbol_count_i, EarlyWidth'(block_lag));
        end else begin
          early_o <= early_i & ~FollowFlag;
        end
      end
      turn_partial <= turn_base + (NcoWidth'(mid_angle) << AngleShift);
      lag_fine <= NcoWidth'(block_lag >>> 3) + NcoWidth'(block_lag >>> 8);
    end
  end

  // Estimate, and the turn to the preamble point at this tau from the centre of the last two
  // blocks, 16.5 symbols back, at the estimate less the early frequency that the estimate's
  // phase already runs at (33/1024 of the lag sum)
  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      estimate <= FreqWidth'(lag_sum_o >>> LagShift);
      turn <= turn_partial + lag_fine;
    end
  end

  // Magnitude estimate of the point at tau, the larger rail plus half the smaller
  function automatic logic [InterpWidth-1:0] rail_magnitude(
      input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  function automatic logic [FollowLevelWidth-1:0] five_eighths(
      input logic [FollowLevelWidth-1:0] level);
    return (level >> 1) + (level >> 3);
  endfunction

  // A half is clean when its level reaches 5/8 of its magnitude sum and 1/16 of the nominal
  // level of 8 symbols. The level carries the CORDIC gain and a sixteenth of the sum, so the
  // first test takes 1/16 + 1/512 of the magnitude sum, an effective 0.626. The nominal level is
  // sqrt(2)/64 x 1.647 of the amplitude, and 1/512 + 1/4096 + 1/16384 of it is 0.062 of that.
  // The floor is that low so that a next burst 18 dB below the carrier before it still gives
  // clean blocks, which then restart the amplitude.
  always_ff @(posedge clk_i) begin
    if (measure.valid) begin
      rail_i <= rail_magnitude(measure.interp[1].i);
      rail_q <= rail_magnitude(measure.interp[1].q);
      magnitude_level <= FollowLevelWidth'((half_state.magnitude >> 4) + (half_state.magnitude >> 9));
      floor_level <= (amplitude_i >> 9) + (amplitude_i >> 12) + (amplitude_i >> 14);
      previous_pair <= (FollowLevelWidth + 1)'(block_state.previous_min) +
          (FollowLevelWidth + 1)'(block_state.previous_max);
      first_fraction <= five_eighths(half_state.first_level);
      previous_fraction <= five_eighths(block_state.previous_max);
      angle_offset <= first_angle - last_angle_i;
    end
  end

  // Half level and angle turn
  always_ff @(posedge clk_i) begin
    logic [FollowLevelWidth-1:0] level;
    level = FollowLevelWidth'(block_level_i);
    if (valid[0]) begin
      rail_larger <= (rail_i >= rail_q) ? rail_i : rail_q;
      rail_smaller <= (rail_i >= rail_q) ? rail_q : rail_i;
      half_level <= level;
      half_clean <= !block_level_i[InterpWidth-1] && level >= magnitude_level &&
          LevelWidth'(level) >= floor_level;
      second_fraction <= five_eighths(level);
      second_larger <= level >= half_state.first_level;
      second_even <= level >= first_fraction;
      second_above_previous <= level >= previous_fraction;
      first_above_previous <= half_state.first_level >= previous_fraction;
      previous_above_first <= block_state.previous_min >= first_fraction;
      turn_halves <= block_angle_i - first_angle;
    end
  end

  // Block tests, block angle and the step residual. A block is clean when both halves are and
  // the smaller level reaches 5/8 of the larger. The last clean block passed the same test, so
  // the four levels are even when each of this block's reaches 5/8 of the other's larger and
  // the other's smaller reaches 5/8 of each of this block's.
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      point_magnitude <= FollowMagnitudeWidth'(rail_larger) + FollowMagnitudeWidth'(rail_smaller >> 1);
      follow_clean <= half_clean && half_state.first_clean && second_even &&
          half_state.first_level >= second_fraction;
      four_even <= block_state.reference_valid && second_above_previous && first_above_previous &&
          previous_above_first && block_state.previous_min >= second_fraction;
      follow_angle <= first_angle + (turn_halves >>> 1);
      residual <= angle_offset + (turn_halves >>> 1) - (turn_halves <<< 1);
    end
  end

  // Follow state write-back. The first symbol sets the flag and clears the reference, and its
  // half state is not read before the first half has written it.
  always_comb begin
    half_next = half_state;
    half_next.magnitude = follow_restart ? point_magnitude : half_state.magnitude + point_magnitude;
    if (first_half_end) begin
      half_next.first_level = half_level;
      half_next.first_clean = half_clean;
    end
    block_next = block_state;
    if (starting) begin
      block_next = '0;
      block_next.following = 1'b1;
    end else if (follow_end) begin
      block_next.previous_min = second_larger ? half_state.first_level : half_level;
      block_next.previous_max = second_larger ? half_level : half_state.first_level;
      block_next.reference_valid = follow_clean;
    end
  end

  // Follow step. The step between blocks is unwrapped around twice the turn between the
  // block's halves, and the frequency takes half of it over the 16 symbols, which is step / 32.
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      follow_step   <= (FollowStepWidth'(turn_halves) <<< 1) + FollowStepWidth'(residual);
      follow_update <= follow_end && follow_clean && four_even;
    end
  end

  // Amplitude restart on a step. A carrier whose half level is L gives an amplitude of
  // 64 / (sqrt(2) x 1.647) L, so the four half levels of the step take 6.875 times their sum.
  always_ff @(posedge clk_i) begin
    if (valid[0]) begin
      level_total <= (FollowLevelWidth + 2)'(previous_pair) +
          (FollowLevelWidth + 2)'(half_state.first_level) +
          (FollowLevelWidth + 2)'(FollowLevelWidth'(block_level_i));
    end
    if (valid[1]) begin
      restart_partial <= (LevelWidth'(level_total) << 3) - LevelWidth'(level_total);
      restart_eighth  <= LevelWidth'(level_total >> 3);
    end
    if (valid[2]) begin
      restart_amplitude_o <= restart_partial - restart_eighth;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_restart_o <= 1'b0;
    end else if (valid[2]) begin
      level_restart_o <= follow_end && follow_clean && four_even;
    end
  end

  // Preamble reference seed. Every clean follow block hands its own angle, rounded to the
  // reference's width, to frame sync, whether or not the frequency moved on it. The load of the
  // preamble estimate hands 45 degrees, the preamble point of the NCO it sets. The angle is zero
  // without a seed, because the block angle register otherwise holds another channel's.
  always_ff @(posedge clk_i) begin
    logic follow_seed;
    logic load_seed;
    if (valid[2]) begin
      follow_seed = follow_end && follow_clean;
      load_seed   = (gear[2] == GearLoad) && block_clean;
      seed_valid_o <= follow_seed || load_seed;
      seed_angle_o <= follow_seed ?
          ReferenceWidth'((AngleWidth'(follow_angle) + SeedRound) >> SeedShift) :
          load_seed ? LoadSeed : '0;
    end
  end

  // Early load flag for the search block counts in frame sync
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      early_load_o <= early_load;
    end
  end

  // The early load and the follow step share the jump register
  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      jump <= early_load || follow_update;
      jump_freq <= follow_update ? add_saturate(freq_i, FreqWidth'(follow_step >>> 1)) : early_freq;
    end
  end

  // Past the follow start the estimate phase keeps the first half's angle
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      if (!follow_active) begin
        estimate_phase_o <= estimate_tau_i;
      end else if (first_half_end) begin
        estimate_phase_o <= {block_angle_i, (NcoWidth - AngleWidth)'(0)};
      end else begin
        estimate_phase_o <= estimate_phase_i;
      end
    end
  end

  // A long block is clean preamble when its magnitude is at least 3/4 of the nominal one. Both
  // come out of the CORDIC with its gain, so the nominal block mean is sqrt(2)/32 x 1.647 times
  // the amplitude, and 3/4 of that is 1/16 - 1/128 of it. A block that runs into the UW falls
  // below and the load is skipped. At half the nominal level a stretch of UW chips inside the
  // last block of a late burst could pass. The test holds at any carrier offset the short blocks
  // unwrap, because the block is summed at the early frequency.
  assign clean_level = (amplitude_i >> 4) - (amplitude_i >> 7);

  always_ff @(posedge clk_i) begin
    if (valid[0]) begin
      block_clean <= !block_level_i[InterpWidth-1] && (LevelWidth'(block_level_i) >= clean_level);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
    end else begin
      valid <= {valid[LoadStages-2:0], measure.valid};
    end
  end

endmodule
