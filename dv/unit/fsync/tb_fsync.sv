// Frame sync unit testbench. Bursts from gen.py pass an ideal demodulator model (cubic
// interpolation, exact carrier frequency, no loops) and the ingest, Viterbi and descriptor
// sides are modelled just enough to close the loop around the unit.

module tb_fsync
  import sw_pkg::*;
  import sw_demod_pkg::*;
  import sw_fsync_pkg::*;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
);

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam int unsigned SignBits = 8192;
  localparam int Ok = 0;
  localparam int HdrFail = 1;
  localparam int Truncated = 2;
  localparam int UwMiss = 3;
  localparam int Quiet = 4;
  localparam int EventLock = 1;
  localparam int EventFlush = 2;
  localparam int AtPreamble = 1;
  localparam int AtHeader = 2;
  localparam int AtWait = 3;
  localparam int AtPayload = 4;
  localparam int AtWaitHeld = 5;
  localparam int TestEsN0 = 37;
  localparam int KindPlain = 0;
  localparam int KindSweep = 1;
  localparam int KindAngle = 2;
  localparam int KindDrift = 3;
  localparam int KindEarly = 4;
  localparam int KindOneRail = 5;
  localparam int KindRun = 6;
  localparam int KindSilent = 7;
  localparam int KindReturn = 8;
  localparam int KindNeither = 9;
  localparam int KindHoldUw = 10;
  localparam int KindHoldData = 11;
  localparam int KindHoldEnd = 12;
  localparam int KindHoldSeed = 13;
  localparam int KindThird = 14;
  localparam int KindLoaded = 15;
  // Search end rules, on the decisions that the bench drives
  localparam int RuleBlockSymbols = 16;
  localparam int RuleDataBlocks = 6;
  localparam int RuleSeenBlocks = 2;
  localparam int RuleCarrierQuietBlocks = 2;
  localparam int RuleQuietBlocks = 3;
  // The demodulator's early load, which the bench gives the loaded burst on this symbol
  localparam int RuleEarlyLoadSymbol = 49;
  localparam int SearchLimitSymbol = 312;
  localparam int HoldSymbols = 112;
  // The UW window level follows |I| + |Q| at tau over the first search symbols. Kept in whole
  // units with a step of 1/16 of the difference, it can stop up to 15 short of the exact average.
  localparam int LevelSymbols = 96;
  localparam real LevelTolerance = 16.0;
  // Symbols of silence and noise that the generator puts after every burst
  localparam int TailSymbols = 40;
  localparam int SearchLastSymbol = 32767;
  // Why a search ends
  localparam int EndData = 1;
  localparam int EndQuiet = 2;
  localparam int EndLimit = 3;
  localparam int EndHold = 4;
  // The rule and the wrong ones that the cases must tell apart
  localparam int RuleRight = 0;
  localparam int RuleZeroData = 1;
  localparam int RuleNeitherResets = 2;
  localparam int RuleNeitherData = 3;
  localparam int RuleNoHold = 4;
  localparam int RuleTwoQuiet = 5;
  localparam int RuleNoForget = 6;
  // Worst TOA error of the noise-free sweep in 1/64 symbol, both for the reported TOA and for
  // the timing preset of the first header symbol, which is not rounded to the TOA step
  localparam real SweepLimit = 1.0;
  // Carrier phase error at the first header symbol of a residual-angle burst
  localparam real AngleLimitDegrees = 10.0;
  // The UW pattern's own cross-rail terms bias the walk by up to about 8 degrees at a timing offset
  // of an eighth of a symbol, and the residual angle by up to about 3
  localparam real DriftBiasDegrees = 12.0;
  localparam real DriftBiasFreq = 8.0e-4;
  localparam real Pi = 3.14159265358979;
  localparam int HeaderBits = 40;
  localparam int TailBits = 6;
  localparam int CodeStates = 64;
  localparam longint WatchdogCycles = 20_000_000;
  localparam int HeldHeaderCycles = 4000 * NumChannels;

  typedef struct {
    int channel;
    int outcome;
    int event_kind;
    int where;
    int offset;
    int length;
    longint base;
    longint start;
    longint detect;
    int uw;
    int rotation;
    int freq24;
    int phase0;
    int sym_rate;
    logic [39:0] header40;
    int symbols;
    longint toa_milli;
    int noisy;
    int esn0;
    int amplitude;
    longint end_cursor;
    int end_exact;
    int freq_hz;
    int mcrb_milli;
    int twin;
    int kind;
    int residual_micro;
    logic [91:0] header_signs;
    logic [SignBits-1:0] payload_signs;
    int drift24;
    int drift_offset_micro;
    int jump_micro;
  } scenario_t;

  // What the monitors saw during the current burst of a channel
  typedef struct {
    bit allocated;
    bit slot;
    bit header_posted;
    bit burst_posted;
    int header_written;
    int payload_written;
    int sign_errors;
    bit marker;
    bit abort;
    logic [1:0] post_status;
    bit described;
    logic [$bits(descriptor_t)-1:0] report;
    bit missed;
    int header_visits;
    int payload_visits;
    int visits;
    bit lock_lost;
    bit flush_sent;
    bit need_checked;
    bit found;
    int found_symbol;
  } seen_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  sw_symbol_if #(.NumChannels(NumChannels)) symbol ();
  sw_writeback_if #(.NumChannels(NumChannels)) writeback ();
  sw_soft_if #(.NumChannels(NumChannels)) soft_ring ();
  sw_post_if #(.NumChannels(NumChannels)) post ();
  sw_header_if #(.NumChannels(NumChannels)) header ();
  sw_descriptor_if #(.NumChannels(NumChannels)) descriptor ();
  sw_event_if #(.NumChannels(NumChannels)) events ();

  sw_frame_sync #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .symbol    (symbol.sink),
      .writeback (writeback.source),
      .soft_ring (soft_ring.writer),
      .post      (post.source),
      .header    (header.user),
      .descriptor(descriptor.user),
      .events    (events.source)
  );

  always #1 clk_i = ~clk_i;

  scenario_t scenario[$];
  int sample_i[];
  int sample_q[];
  int pending[NumChannels][$];
  int current[NumChannels];
  bit in_flight[NumChannels];
  bit first_pending[NumChannels];
  longint cursor[NumChannels];
  bit rearm_known[NumChannels];
  longint rearm_at[NumChannels];
  step_t step[NumChannels];
  ctx_t stored_ctx[NumChannels];
  bit wait_header[NumChannels];
  bit wait_descriptor[NumChannels];
  seen_t seen[NumChannels];
  int header_timer[NumChannels];
  logic [39:0] header_pending[NumChannels];
  int slots_used[NumChannels];
  int stray_takes;
  int errors;
  int finished;
  real square_sum[2];
  real mcrb_sum[2];
  int noisy_count[2];
  longint clean_worst;
  longint sweep_worst;
  real sweep_preset_worst;
  int sweep_count;
  real header_instant[NumChannels];
  real phase_error[NumChannels];
  int header_freq_error[NumChannels];
  bit phase_measured[NumChannels];
  real phase_square_sum[5];
  real phase_worst[5];
  int phase_count[5];
  int header_soft[NumChannels][2*HeaderSymbols];
  soft_t decisions[NumChannels][$];
  int early_miss_count;
  int one_rail_count;
  int run_partial_count;
  int run_complete_count;
  int silent_count;
  int return_count;
  int neither_count;
  int third_count;
  int loaded_count;
  int hold_uw_count;
  int hold_data_count;
  int hold_end_count;
  int hold_seed_count;
  // Preamble reference seeds by scenario and tracked symbol, angles in 2^-ReferenceWidth cycle
  int seed_angle[int][int];
  bit level_search[NumChannels];
  int level_sample[NumChannels];
  real level_reference[NumChannels];
  real level_worst;
  int level_checks;
  longint twin_toa[int];
  int twin_rotation[int];

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  // Stimulus files
  task automatic load(input string directory);
    int file;
    int count;
    int status;
    file = $fopen({directory, "/scenarios.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/scenarios.txt", directory);
    end
    status = $fscanf(file, "%d", count);
    for (int index = 0; index < count; index++) begin
      scenario_t s;
      status = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d %d %d %h %h %d %d %d",
          s.channel,
          s.outcome,
          s.event_kind,
          s.where,
          s.offset,
          s.length,
          s.base,
          s.start,
          s.detect,
          s.uw,
          s.rotation,
          s.freq24,
          s.phase0,
          s.sym_rate,
          s.header40,
          s.symbols,
          s.toa_milli,
          s.noisy,
          s.esn0,
          s.amplitude,
          s.end_cursor,
          s.end_exact,
          s.freq_hz,
          s.mcrb_milli,
          s.twin,
          s.kind,
          s.residual_micro,
          s.header_signs,
          s.payload_signs,
          s.drift24,
          s.drift_offset_micro,
          s.jump_micro
      );
      if (status != 32) begin
        $fatal(1, "scenario %0d: read %0d fields", index, status);
      end
      scenario.push_back(s);
    end
    $fclose(file);
    file = $fopen({directory, "/seeds.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/seeds.txt", directory);
    end
    status = $fscanf(file, "%d", count);
    for (int index = 0; index < count; index++) begin
      int scenario_index;
      int symbol_index;
      int angle;
      status = $fscanf(file, "%d %d %d", scenario_index, symbol_index, angle);
      if (status != 3) begin
        $fatal(1, "seed %0d: read %0d fields", index, status);
      end
      seed_angle[scenario_index][symbol_index] = angle;
    end
    $fclose(file);
    file = $fopen({directory, "/samples.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/samples.txt", directory);
    end
    status   = $fscanf(file, "%d", count);
    sample_i = new[count];
    sample_q = new[count];
    for (int index = 0; index < count; index++) begin
      status = $fscanf(file, "%d %d", sample_i[index], sample_q[index]);
    end
    $fclose(file);
  endtask

  // Ideal demodulator: cubic Lagrange interpolation and exact derotation
  function automatic cplx_t interpolate(input scenario_t s, input real instant, input real phase);
    real fraction;
    real weight[4];
    real value_i;
    real value_q;
    real angle;
    real rotated_i;
    real rotated_q;
    int whole;
    cplx_t result;
    whole = int'($floor(instant));
    fraction = instant - whole;
    weight[0] = -fraction * (fraction - 1) * (fraction - 2) / 6;
    weight[1] = (fraction + 1) * (fraction - 1) * (fraction - 2) / 2;
    weight[2] = -(fraction + 1) * fraction * (fraction - 2) / 2;
    weight[3] = (fraction + 1) * fraction * (fraction - 1) / 6;
    value_i = 0;
    value_q = 0;
    for (int tap = 0; tap < 4; tap++) begin
      int index;
      index = whole - 1 + tap;
      if (index >= 0 && index < s.length) begin
        value_i += weight[tap] * sample_i[s.offset+index];
        value_q += weight[tap] * sample_q[s.offset+index];
      end
    end
    angle = -2.0 * 3.141592653589793 * phase;
    rotated_i = value_i * $cos(angle) - value_q * $sin(angle);
    rotated_q = value_i * $sin(angle) + value_q * $cos(angle);
    result.i = InterpWidth'(int'(rotated_i));
    result.q = InterpWidth'(int'(rotated_q));
    return result;
  endfunction

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic logic signed [SoftWidth-1:0] quantize_soft(input real value,
                                                                input int amplitude);
    int level;
    level = int'(value * 3.5 / amplitude);
    if (level > 7) level = 7;
    if (level < -7) level = -7;
    return SoftWidth'(level);
  endfunction

  function automatic symbol_t visit(input int channel, input bit flush, input bit locked);
    scenario_t s;
    symbol_t record;
    longint base_count;
    logic [MuWidth-1:0] mu;
    logic [PhaseWidth-1:0] phase;
    real tau;
    real frequency;
    int nco_freq;
    s = scenario[current[channel]];
    record = '0;
    base_count = cursor[channel] + longint'(step[channel].fetch_offset);
    mu = first_pending[channel] ? '0 : stored_ctx[channel].timing.mu;
    phase = first_pending[channel] ? PhaseWidth'(s.phase0) : stored_ctx[channel].carrier.phase;
    // The NCO runs at the coarse frequency plus the loop's, which only frame sync changes here
    nco_freq = s.freq24 + s.drift24 +
        (first_pending[channel] ? 0 : int'(stored_ctx[channel].carrier.freq));
    frequency = real'(nco_freq) / 16777216.0;
    tau = real'(base_count - s.base) + 2.0 + real'(mu) / 65536.0;
    for (int point = 0; point < NumInterp; point++) begin
      record.interp[point] =
          interpolate(s, tau + point - 1, real'(phase) / 65536.0 + (point - 1) * frequency / 4.0);
    end
    record.decision.i = quantize_soft(real'(record.interp[1].i), s.amplitude);
    record.decision.q = quantize_soft(real'(record.interp[3].q), s.amplitude);
    record.first = first_pending[channel];
    record.flush = flush;
    record.locked = locked;
    record.esn0 = EsN0Width'(TestEsN0);
    record.base_count = CountWidth'(base_count);
    record.tau_position = {CountWidth'(base_count + 2), mu};
    record.step.advance = StepWidth'(4);
    record.step.fetch_offset = '0;
    record.step.need = StepWidth'(IssueSamples);
    record.init.coarse_freq = FreqWidth'(s.freq24 + s.drift24);
    record.init.detect_count = CountWidth'(s.detect);
    record.init.uw_select = 2'(s.uw);
    record.init.sym_rate = SymRateWidth'(s.sym_rate);
    record.ctx = stored_ctx[channel];
    record.ctx.timing.mu = mu;
    record.ctx.carrier.freq = first_pending[channel] ? '0 : stored_ctx[channel].carrier.freq;
    record.ctx.carrier.phase = phase + PhaseWidth'(nco_freq >>> 8);
    // The bench has no loop, so the derotation phase frame sync sees is the stored one
    record.phase_tau = {record.ctx.carrier.phase, record.ctx.carrier.phase_fraction};
    // Only a drifting burst stands for one that missed the preamble estimate
    record.ctx.carrier.loaded = (s.kind != KindDrift);
    // Seeds stand for the carrier loop's clean follow blocks, which only the seeded burst has
    if (!first_pending[channel] && stored_ctx[channel].fsync.state == FsPreamble &&
        seed_angle.exists(current[channel]) &&
        seed_angle[current[channel]].exists(seen[channel].visits)) begin
      record.seed.valid = 1'b1;
      record.seed.angle = ReferenceWidth'(seed_angle[current[channel]][seen[channel].visits]);
    end
    // The loaded burst stands for a search whose loop takes the early frequency
    record.early_load = s.kind == KindLoaded && !first_pending[channel] &&
        stored_ctx[channel].fsync.state == FsPreamble &&
        seen[channel].visits == RuleEarlyLoadSymbol;

    // Phase error at the first header symbol, after the UW preset
    if (stored_ctx[channel].fsync.uw_found && stored_ctx[channel].fsync.state == FsHeader &&
        stored_ctx[channel].fsync.symbol_count == '0 && !first_pending[channel]) begin
      real correct;
      real error;
      correct = real'(s.phase0) / 65536.0 +
          real'(s.residual_micro + s.drift_offset_micro + s.jump_micro) / 1.0e6 +
          real'(s.rotation) / 4.0 +
          real'(s.freq24) / 16777216.0 * (tau - real'(s.start) - 2.0) / 4.0;
      header_freq_error[channel] = nco_freq - s.freq24;
      error = real'(phase) / 65536.0 - correct;
      error = error - $floor(error + 0.5);
      phase_error[channel] = 360.0 * error;
      phase_measured[channel] = 1'b1;
      header_instant[channel] = tau;
    end
    return record;
  endfunction

  // Soft-decision Viterbi decoder of the header, independent of the unit's own decoder
  function automatic logic [HeaderBits-1:0] decode_header(input int channel);
    localparam int Steps = HeaderBits + TailBits;
    int metric[CodeStates];
    int next_metric[CodeStates];
    int from_state[Steps][CodeStates];
    bit input_bit[Steps][CodeStates];
    int state;
    logic [HeaderBits-1:0] bits;
    for (int code_state = 0; code_state < CodeStates; code_state++) begin
      metric[code_state] = (code_state == 0) ? 0 : -1_000_000;
    end
    for (int step_index = 0; step_index < Steps; step_index++) begin
      for (int code_state = 0; code_state < CodeStates; code_state++) begin
        next_metric[code_state] = -2_000_000;
      end
      for (int code_state = 0; code_state < CodeStates; code_state++) begin
        for (int bit_value = 0; bit_value < 2; bit_value++) begin
          logic [6:0] register;
          int candidate;
          int target;
          register = {1'(bit_value), 6'(code_state)};
          candidate = metric[code_state];
          candidate += (^(register & 7'o171)) ? -header_soft[channel][2*step_index] :
              header_soft[channel][2*step_index];
          candidate += (^(register & 7'o133)) ? -header_soft[channel][2*step_index+1] :
              header_soft[channel][2*step_index+1];
          target = int'(register[6:1]);
          if (candidate > next_metric[target]) begin
            next_metric[target] = candidate;
            from_state[step_index][target] = code_state;
            input_bit[step_index][target] = 1'(bit_value);
          end
        end
      end
      metric = next_metric;
    end
    state = 0;
    bits  = '0;
    for (int step_index = Steps - 1; step_index >= 0; step_index--) begin
      if (step_index < HeaderBits) begin
        bits[HeaderBits-1-step_index] = input_bit[step_index][state];
      end
      state = from_state[step_index][state];
    end
    return bits;
  endfunction

  function automatic int absolute(input int value);
    return value < 0 ? -value : value;
  endfunction

  // The symbol on which the rules end the search among the first `count` decisions of the burst
  // (-1 if none) and why, with the data blocks since the start or the last carrier block, the
  // blocks without any soft magnitude and the other blocks that are neither, up to that symbol.
  // A variant other than RuleRight applies one of the wrong rules that a case must tell apart.
  function automatic void search_rule(input int channel, input int count, input int variant,
                                      output int end_symbol, output int cause, output int run,
                                      output int zero_blocks, output int neither_blocks);
    int sum_i;
    int sum_q;
    int magnitude_sum;
    int seen_blocks;
    int quiet;
    bit quiet_carrier;
    int carrier_end;
    bit loaded;
    end_symbol = -1;
    cause = 0;
    run = 0;
    zero_blocks = 0;
    neither_blocks = 0;
    seen_blocks = 0;
    quiet = 0;
    quiet_carrier = 1'b0;
    carrier_end = -1;
    loaded = current[channel] >= 0 && scenario[current[channel]].kind == KindLoaded;
    sum_i = 0;
    sum_q = 0;
    magnitude_sum = 0;
    for (int symbol_index = 0; symbol_index < count; symbol_index++) begin
      int value_i;
      int value_q;
      bit held;
      value_i = int'(decisions[channel][symbol_index].i);
      value_q = int'(decisions[channel][symbol_index].q);
      sum_i += value_i;
      sum_q += value_q;
      magnitude_sum += absolute(value_i) + absolute(value_q);

      // Block end
      if (symbol_index % RuleBlockSymbols == RuleBlockSymbols - 1) begin
        int spread;
        bit data;
        bit carrier;
        spread = absolute(sum_i) + absolute(sum_q);
        data = 2 * spread < magnitude_sum;
        carrier = 4 * spread >= 3 * magnitude_sum && magnitude_sum > 0;
        if (magnitude_sum == 0) zero_blocks++;
        else if (!data && !carrier) neither_blocks++;
        if (!carrier && variant == RuleNeitherData) data = 1'b1;
        if (magnitude_sum == 0 && variant == RuleZeroData) data = 1'b1;
        if (data) begin
          run++;
          seen_blocks++;
          quiet = 0;
          quiet_carrier = 1'b0;
        end else begin
          quiet++;
          if (carrier || variant == RuleNeitherResets) run = 0;
          if (carrier) carrier_end = symbol_index;
          if (carrier) quiet_carrier = 1'b1;
        end
        if (data && run == RuleDataBlocks) begin
          end_symbol = symbol_index;
          cause = EndData;
        end else if (!data && seen_blocks >= RuleSeenBlocks &&
                     (quiet == RuleQuietBlocks ||
                      (quiet == RuleCarrierQuietBlocks &&
                       (quiet_carrier || variant == RuleTwoQuiet)))) begin
          end_symbol = symbol_index;
          cause = EndQuiet;
        end
        sum_i = 0;
        sum_q = 0;
        magnitude_sum = 0;
      end

      // Early load
      if (loaded && symbol_index == RuleEarlyLoadSymbol && !quiet_carrier &&
          variant != RuleNoForget) begin
        seen_blocks = 0;
      end

      // Limit and hold
      held = carrier_end >= 0 && symbol_index - carrier_end <= HoldSymbols &&
          symbol_index < SearchLastSymbol && variant != RuleNoHold;
      if (end_symbol < 0 && symbol_index >= SearchLimitSymbol && !held) begin
        end_symbol = symbol_index;
        cause = symbol_index == SearchLimitSymbol ? EndLimit : EndHold;
      end
      if (end_symbol >= 0) break;
    end
  endfunction

  function automatic void start_next(input int channel);
    seen[channel] = '{default: 0};
    decisions[channel].delete();
    phase_measured[channel] = 1'b0;
    if (pending[channel].size() == 0) begin
      current[channel] = -1;
      return;
    end
    current[channel] = pending[channel].pop_front();
    first_pending[channel] = 1'b1;
    cursor[channel] = scenario[current[channel]].base + scenario[current[channel]].start;
    step[channel] = '{advance: '0, fetch_offset: '0, need: StepWidth'(IssueSamples)};
    wait_header[channel] = 1'b0;
    wait_descriptor[channel] = 1'b0;
    for (int bit_index = 0; bit_index < $bits(fsync_ctx_t); bit_index++) begin
      stored_ctx[channel].fsync[bit_index] = 1'($urandom);
    end
  endfunction

  // Issue, at least eight cycles apart, round-robin
  int gap;
  int since_issue;
  int next_channel;

  always @(posedge clk_i) begin
    symbol.valid <= 1'b0;
    since_issue  <= since_issue + 1;
    if (rst_ni && since_issue >= gap) begin
      for (int offset = 0; offset < NumChannels; offset++) begin
        int channel;
        bit flush;
        bit locked;
        bit ready;
        scenario_t s;
        symbol_t record;
        channel = (next_channel + offset) % NumChannels;
        if (current[channel] < 0 || in_flight[channel]) continue;
        s = scenario[current[channel]];
        flush = 1'b0;
        locked = !seen[channel].lock_lost;
        // Like the ingest, keep flushing until a write-back carries the flush
        if (s.event_kind == EventFlush) begin
          unique case (s.where)
            AtPreamble: flush = seen[channel].visits >= 100;
            AtHeader: flush = seen[channel].header_visits >= 10;
            AtWait, AtWaitHeld: flush = wait_header[channel];
            AtPayload: flush = seen[channel].payload_visits >= 20;
            default: flush = 1'b0;
          endcase
          flush = flush || seen[channel].flush_sent;
        end
        if (s.event_kind == EventLock) begin
          unique case (s.where)
            AtHeader: locked = locked && seen[channel].header_visits < 10;
            AtWait:
            locked = locked && !(stored_ctx[channel].fsync.state == FsWaitHead && wait_header[channel]);
            AtPayload: locked = locked && seen[channel].payload_visits < 20;
            default: ;
          endcase
        end
        ready = flush || ((!wait_header[channel] || header.ready[channel]) &&
                          (!wait_descriptor[channel] || descriptor.free[channel]));
        if (!ready) continue;
        record = visit(channel, flush, locked);
        decisions[channel].push_back(record.decision);
        level_search[channel] = !flush && (first_pending[channel] ||
            !stored_ctx[channel].fsync.uw_found || stored_ctx[channel].fsync.state == FsPreamble);
        level_sample[channel] = absolute(int'(record.interp[1].i)) +
            absolute(int'(record.interp[1].q));
        symbol.valid   <= 1'b1;
        symbol.channel <= ChannelIndexWidth'(channel);
        symbol.symbol  <= record;
        seen[channel].flush_sent |= flush;
        seen[channel].lock_lost |= !locked;
        in_flight[channel] = 1'b1;
        first_pending[channel] = 1'b0;
        seen[channel].visits++;
        if (!stored_ctx[channel].fsync.uw_found || stored_ctx[channel].fsync.state == FsPreamble) begin
        end else if (stored_ctx[channel].fsync.state == FsHeader) begin
          seen[channel].header_visits++;
        end else if (stored_ctx[channel].fsync.state != FsWaitHead) begin
          seen[channel].payload_visits++;
        end
        next_channel <= (channel + 1) % NumChannels;
        since_issue <= 0;
        gap <= 7 + int'($urandom_range(0, 3));
        break;
      end
    end
  end

  // Viterbi side: header results after a delay, taken by the unit
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      header.ready <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (header_timer[channel] > 0) begin
          header_timer[channel] <= header_timer[channel] - 1;
          if (header_timer[channel] == 1) begin
            header.ready[channel] <= 1'b1;
            header.bits[channel]  <= header_pending[channel];
          end
        end
      end
      if (header.take) begin
        if (!header.ready[header.take_channel]) begin
          fail("take of a channel without a header result");
        end
        header.ready[header.take_channel] <= 1'b0;
        if (!wait_header[header.take_channel]) begin
          stray_takes++;
        end
      end
    end
  end

  // Descriptor slots, freed as soon as they are written
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      descriptor.free[channel] = slots_used[channel] < 2;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      descriptor.next_slot <= '0;
      for (int channel = 0; channel < NumChannels; channel++) slots_used[channel] <= 0;
    end else begin
      if (descriptor.allocate) begin
        int channel;
        channel = int'(descriptor.allocate_channel);
        descriptor.next_slot[channel] <= !descriptor.next_slot[channel];
        slots_used[channel] <= slots_used[channel] + 1 - int'(descriptor.write &&
                                                               int'(descriptor.write_channel) == channel);
        seen[channel].allocated = 1'b1;
        seen[channel].slot = descriptor.next_slot[channel];
      end
      if (descriptor.write) begin
        int channel;
        channel = int'(descriptor.write_channel);
        if (!(descriptor.allocate && int'(descriptor.allocate_channel) == channel)) begin
          slots_used[channel] <= slots_used[channel] - 1;
        end
        if (seen[channel].described) fail($sformatf("channel %0d: second descriptor", channel));
        if (descriptor.write_slot != seen[channel].slot) fail("descriptor slot");
        seen[channel].described = 1'b1;
        seen[channel].report = descriptor.write_data;
      end
    end
  end

  assign soft_ring.room = '1;

  // Soft symbols, posts and events
  always @(posedge clk_i) begin
    if (rst_ni && soft_ring.valid) begin
      int channel;
      scenario_t s;
      bit expect_i;
      bit expect_q;
      channel = int'(soft_ring.channel);
      s = scenario[current[channel]];
      if (seen[channel].burst_posted) begin
        int index;
        index = seen[channel].payload_written;
        expect_i = s.payload_signs[2*s.symbols-1-2*index];
        expect_q = s.payload_signs[2*s.symbols-2-2*index];
        seen[channel].payload_written++;
      end else begin
        int index;
        index = seen[channel].header_written;
        if (index < HeaderSymbols) begin
          header_soft[channel][2*index] = int'(soft_ring.data.i);
          header_soft[channel][2*index+1] = int'(soft_ring.data.q);
        end
        expect_i = index < HeaderSymbols ? s.header_signs[91-2*index] : 1'b0;
        expect_q = index < HeaderSymbols ? s.header_signs[90-2*index] : 1'b0;
        seen[channel].header_written++;
      end
      // This bench has no carrier loop, so what is left of a drift or of the UW frequency
      // estimate turns the payload, and only the header signs of a drifting or seeded burst are
      // checked
      if ((s.noisy == 0) && !((s.kind == KindDrift || s.kind == KindHoldSeed) &&
                              seen[channel].burst_posted) &&
          (soft_ring.data.i[SoftWidth-1] != expect_i || soft_ring.data.q[SoftWidth-1] != expect_q ||
           soft_ring.data.i == '0 || soft_ring.data.q == '0)) begin
        seen[channel].sign_errors++;
      end
    end
    if (rst_ni && post.valid) begin
      int channel;
      scenario_t s;
      channel = int'(post.channel);
      s = scenario[current[channel]];
      unique case (2'(post.kind))
        2'd0: begin
          seen[channel].header_posted = 1'b1;
          if (seen[channel].header_written != HeaderSymbols) fail("header post after wrong count");
          if (header_timer[channel] != 0 || header.ready[channel]) begin
            fail($sformatf("channel %0d: header post while the last header job is out", channel));
          end
          header_pending[channel] <= s.header40;
          if (s.event_kind == EventFlush && s.where == AtWait) begin
            header_timer[channel] <= 3000;
          end else if (s.event_kind == EventFlush && s.where == AtWaitHeld) begin
            header_timer[channel] <= HeldHeaderCycles;
          end else begin
            header_timer[channel] <= 20 + int'($urandom_range(0, 400));
          end
        end
        2'd1: begin
          seen[channel].burst_posted = 1'b1;
          if (post.symbols != 16'(s.symbols)) begin
            fail($sformatf(
                 "channel %0d: payload symbols %0d, expected %0d", channel, post.symbols, s.symbols
                 ));
          end
          if (post.header != header_t'(s.header40[39:8])) fail("burst post header");
          if (post.slot != seen[channel].slot) fail("burst post slot");
        end
        2'd2: begin
          seen[channel].marker = 1'b1;
          seen[channel].post_status = post.status;
        end
        default: begin
          seen[channel].abort = 1'b1;
          seen[channel].post_status = post.status;
        end
      endcase
    end
    if (rst_ni && events.valid) begin
      if (events.kind != EventUwMiss) fail("event kind");
      seen[events.channel].missed = 1'b1;
    end
  end

  // Ingest side: write-back moves the cursor and ends bursts
  always @(posedge clk_i) begin
    if (rst_ni && writeback.valid) begin
      int channel;
      channel = int'(writeback.channel);
      if (!in_flight[channel]) fail("write-back without a symbol in flight");
      in_flight[channel] = 1'b0;
      stored_ctx[channel] = writeback.ctx;
      if (level_search[channel]) begin
        check_level(channel, writeback.ctx.fsync.level);
      end
      if (writeback.ctx.fsync.uw_found && !seen[channel].found) begin
        seen[channel].found = 1'b1;
        seen[channel].found_symbol = seen[channel].visits - 1;
      end
      step[channel] = writeback.step;
      wait_header[channel] = writeback.wait_header;
      wait_descriptor[channel] = writeback.wait_descriptor;
      if (writeback.mode == ModeTrack && writeback.ctx.fsync.state == FsFinal &&
          !seen[channel].need_checked) begin
        seen[channel].need_checked = 1'b1;
        if (writeback.step.need != StepWidth'(IssueSamples - 1))
          fail("need before the final symbol");
      end
      if (!writeback.flush) begin
        cursor[channel] += longint'(writeback.step.advance);
      end
      if (writeback.mode == ModeSearch) begin
        rearm_known[channel] = writeback.rearm_known;
        rearm_at[channel] = longint'(writeback.rearm_at);
        check_burst(channel, writeback.flush, writeback.rearm_wait);
        start_next(channel);
      end else if (writeback.mode != ModeTrack) begin
        fail("write-back mode");
      end
    end
  end

  // Window level of a search visit against the average that the bench keeps of the same records
  task automatic check_level(input int channel, input logic [SignalLevelWidth-1:0] level);
    int  index;
    real error;
    index = seen[channel].visits - 1;
    if (index == 0) begin
      level_reference[channel] = real'(level_sample[channel]);
    end else if (index < LevelSymbols) begin
      level_reference[channel] += (real'(level_sample[channel]) - level_reference[channel]) / 16.0;
    end
    error = real'(level) - level_reference[channel];
    level_checks++;
    if (magnitude(error) > level_worst) level_worst = magnitude(error);
    if (magnitude(error) > LevelTolerance) begin
      fail($sformatf(
           "channel %0d scenario %0d: window level %0d on search symbol %0d, expected %0.1f",
           channel,
           current[channel],
           level,
           index,
           level_reference[channel]
           ));
    end
  endtask

  // A drifting burst stands for a late detection without the preamble estimate. Frame sync must
  // take the frequency error out and start the header without the walk across the UW, within the
  // pattern's bias and four standard deviations of its estimate at the burst's Es/N0.
  task automatic check_drift(input int channel, input string name, input descriptor_t report);
    scenario_t s;
    real sigma;
    real phase_limit;
    real freq_limit;
    real freq_error;
    real report_error;
    logic [HeaderBits-1:0] decoded;
    s = scenario[current[channel]];
    phase_limit = DriftBiasDegrees;
    freq_limit = DriftBiasFreq;
    if (s.noisy != 0) begin
      // One UW half has a phase deviation of 1/sqrt(64 Es/N0) radian
      sigma = 1.0 / $sqrt(64.0 * (10.0 ** (real'(s.esn0) / 10.0)));
      phase_limit += 4.0 * 1.6 * sigma * 180.0 / Pi;
      freq_limit += 4.0 * $sqrt(2.0) * sigma / (2.0 * Pi * 32.0);
    end
    freq_error = real'(header_freq_error[channel]) / 16777216.0;
    report_error = real'(report.freq_hz - s.freq_hz) / real'(s.sym_rate);
    $display("%s: drift %.2e cycle/symbol, after the UW phase %.2f degrees, frequency %.2e, report %.2e (limits %.1f, %.2e)",
             name, real'(s.drift24) / 16777216.0, phase_error[channel], freq_error, report_error,
             phase_limit, freq_limit);
    // Only a drifting burst sends its header through the Viterbi code, so the others keep the
    // sign check of their header symbols alone
    decoded = decode_header(channel);
    if (s.kind == KindDrift && decoded != s.header40) begin
      fail($sformatf("%s: header decoded as %h, sent %h", name, decoded, s.header40));
    end
    if (magnitude(phase_error[channel]) > phase_limit) fail({name, ": phase after the drift"});
    if (freq_error > freq_limit || freq_error < -freq_limit) fail({name, ": frequency after the drift"});
    if (report_error > freq_limit + 1.0e-5 || report_error < -freq_limit - 1.0e-5)
      fail({name, ": report frequency after the drift"});
  endtask

  function automatic int confirm_symbol(input int channel);
    scenario_t s;
    real uw_end;
    s = scenario[current[channel]];
    uw_end = real'(s.toa_milli) / 16000.0 - real'(s.base);
    return int'((uw_end - real'(s.start) - 2.0) / 4.0) + 1;
  endfunction

  // A UW after a run of data must be found, both with five data blocks and some symbols before
  // its confirmation and when the confirmation completes the sixth data block
  task automatic check_run(input int channel, input string name);
    int confirm;
    int trigger;
    int cause;
    int run;
    int zero_blocks;
    int neither_blocks;
    confirm = confirm_symbol(channel);
    if (!seen[channel].found || seen[channel].found_symbol != confirm) begin
      fail($sformatf(
           "%s: UW found on symbol %0d, expected %0d", name, seen[channel].found_symbol, confirm));
    end
    search_rule(channel, confirm + 1, RuleRight, trigger, cause, run, zero_blocks, neither_blocks);
    if (confirm % RuleBlockSymbols == RuleBlockSymbols - 1) begin
      if (trigger != confirm || cause != EndData) begin
        fail($sformatf(
             "%s: the sixth data block ends on symbol %0d, not on the confirmation", name, trigger
             ));
      end else begin
        run_complete_count++;
      end
    end else if (trigger >= 0 || run != RuleDataBlocks - 1) begin
      fail($sformatf(
           "%s: %0d data blocks before the confirmation, early end on %0d", name, run, trigger));
    end else begin
      run_partial_count++;
    end
  endtask

  // A UW well past the last candidate behind a carrier must be found, and the search must owe
  // that to the hold
  task automatic check_hold_uw(input int channel, input string name);
    int confirm;
    int trigger;
    int cause;
    int run;
    int zero_blocks;
    int neither_blocks;
    bit good;
    confirm = confirm_symbol(channel);
    $display("%s: UW behind a carrier found on symbol %0d", name, seen[channel].found_symbol);
    good = seen[channel].found && seen[channel].found_symbol == confirm;
    if (!good) begin
      fail($sformatf(
           "%s: UW found on symbol %0d, expected %0d", name, seen[channel].found_symbol, confirm));
    end
    search_rule(channel, confirm, RuleRight, trigger, cause, run, zero_blocks, neither_blocks);
    if (trigger >= 0) begin
      fail($sformatf("%s: the rules end the search on symbol %0d", name, trigger));
      good = 1'b0;
    end
    search_rule(channel, confirm, RuleNoHold, trigger, cause, run, zero_blocks, neither_blocks);
    if (trigger != SearchLimitSymbol) begin
      fail($sformatf("%s: without the hold the search ends on %0d, not at the limit", name, trigger));
      good = 1'b0;
    end
    if (good) hold_uw_count++;
  endtask

  task automatic check_burst(input int channel, input bit flushed, input bit rearm);
    scenario_t s;
    seen_t v;
    descriptor_t report;
    string name;
    s = scenario[current[channel]];
    v = seen[channel];
    report = descriptor_t'(v.report);
    name = $sformatf("channel %0d scenario %0d", channel, current[channel]);
    finished++;
    unique case (s.outcome)
      Ok: begin
        longint error;
        if (!v.described || report.status != StatusOk) begin
          fail({name, ": no ok report"});
          return;
        end
        if (flushed || rearm) fail({name, ": flush or rearm after a good burst"});
        if (v.payload_written != s.symbols) fail({name, ": payload symbol count"});
        if (v.sign_errors != 0) fail($sformatf("%s: %0d soft symbols wrong", name, v.sign_errors));
        // Near 45 degrees the neighbouring rotation toward the residual angle is also right,
        // because the residual estimate then carries the other 90 degrees
        if (int'(report.rotation) != s.rotation &&
            !(s.kind == KindAngle &&
              int'(report.rotation) == (s.rotation + (s.residual_micro > 0 ? 1 : 3)) % 4)) begin
          fail($sformatf("%s: rotation %0d, expected %0d", name, report.rotation, s.rotation));
        end
        if (!report.header_ok || report.header != header_t'(s.header40[39:8])) begin
          fail({name, ": report header"});
        end
        // A UW past the last candidate takes the UW frequency path, as a late detection does
        if (s.kind == KindDrift || s.kind == KindHoldUw || s.kind == KindHoldSeed) begin
          check_drift(channel, name, report);
        end else if (report.freq_hz != s.freq_hz) begin
          fail($sformatf("%s: frequency %0d Hz, expected %0d", name, report.freq_hz, s.freq_hz));
        end
        if (report.esn0 != EsN0Width'(TestEsN0)) fail({name, ": Es/N0 not from the record"});
        error = longint'(report.toa) * 1000 - s.toa_milli;
        if ((s.noisy != 0 && (error > 16000 || error < -16000)) ||
            ((s.noisy == 0) && (error > 8000 || error < -8000))) begin
          fail($sformatf("%s: TOA error %0.3f", name, real'(error) / 1000.0));
        end
        if (!phase_measured[channel]) begin
          fail({name, ": no header symbol after the UW"});
        end else begin
          int group;
          group = (s.kind == KindDrift) ? 4 : (s.kind == KindAngle) ? 3 : (s.noisy == 0) ? 0 :
              (s.esn0 >= 8) ? 1 : 2;
          phase_square_sum[group] += phase_error[channel] ** 2;
          phase_count[group]++;
          if (magnitude(phase_error[channel]) > phase_worst[group]) begin
            phase_worst[group] = magnitude(phase_error[channel]);
          end
        end
        if (s.kind == KindAngle) begin
          logic [HeaderBits-1:0] decoded;
          decoded = decode_header(channel);
          if (decoded != s.header40) begin
            fail($sformatf("%s: header decoded as %h, sent %h", name, decoded, s.header40));
          end
          if (magnitude(phase_error[channel]) > AngleLimitDegrees) begin
            fail($sformatf("%s: residual angle %0.1f degrees left of %0.1f", name,
                           phase_error[channel], real'(s.residual_micro) * 360.0e-6));
          end
        end
        if (s.kind == KindSweep && phase_measured[channel]) begin
          real preset_error;
          preset_error = 16.0 * (header_instant[channel] - 4.0 -
                                 (real'(s.toa_milli) / 16000.0 - real'(s.base)));
          sweep_count++;
          if (error > sweep_worst) sweep_worst = error;
          if (-error > sweep_worst) sweep_worst = -error;
          if (magnitude(preset_error) > sweep_preset_worst) begin
            sweep_preset_worst = magnitude(preset_error);
          end
        end
        if (s.noisy != 0 && s.kind == KindPlain) begin
          int group;
          group = (s.esn0 >= 8) ? 0 : 1;
          square_sum[group] += (real'(error) / 1000.0) ** 2;
          mcrb_sum[group] += real'(s.mcrb_milli) / 1000.0;
          noisy_count[group]++;
        end else if (s.noisy == 0) begin
          longint distance;
          if (s.kind == KindPlain && error > clean_worst) clean_worst = error;
          if (s.kind == KindPlain && -error > clean_worst) clean_worst = -error;
          distance = cursor[channel] - s.end_cursor;
          if ((s.end_exact != 0 && distance != 0) || distance > 1 || distance < -1) begin
            fail($sformatf("%s: end cursor off by %0d", name, distance));
          end
        end
        if (s.kind == KindRun) begin
          check_run(channel, name);
        end
        if (s.kind == KindHoldUw) begin
          check_hold_uw(channel, name);
        end
        if (s.kind == KindHoldSeed) begin
          check_hold_uw(channel, name);
          if (int'(report.rotation) == s.rotation) hold_seed_count++;
        end
        if (s.twin >= 0) begin
          if (twin_toa.exists(s.twin)) begin
            if (twin_toa[s.twin] != longint'(report.toa) || twin_rotation[s.twin] != int'(report.rotation)) begin
              fail({name, ": twin report differs"});
            end
          end else begin
            twin_toa[s.twin] = longint'(report.toa);
            twin_rotation[s.twin] = int'(report.rotation);
          end
        end
      end
      HdrFail: begin
        if (!v.described || report.status != StatusHdrFail || !v.marker ||
            v.post_status != StatusHdrFail) begin
          fail({name, ": no hdr_fail report"});
        end else if (report.header != header_t'(s.header40[39:8]) || report.header_ok) begin
          fail({name, ": hdr_fail header"});
        end
        if (!rearm || rearm_known[channel] || v.burst_posted) fail({name, ": hdr_fail handling"});
      end
      Truncated: begin
        bit posted;
        posted = (s.where == AtPayload);
        if (!v.described || report.status != StatusTruncated) begin
          fail({name, ": no truncated report"});
        end else if (posted != v.abort || posted == v.marker || v.post_status != StatusTruncated) begin
          fail({name, ": truncation post"});
        end else if (report.header_ok != posted ||
                     report.header != (posted ? header_t'(s.header40[39:8]) : '0)) begin
          fail({name, ": truncated header fields"});
        end
        if (!rearm || rearm_known[channel] != posted || flushed != (s.event_kind == EventFlush)) begin
          fail({name, ": truncation flags"});
        end
        // The hold-off after a truncation in the payload ends where the burst would have ended
        if (posted && rearm_known[channel]) begin
          longint distance;
          distance = rearm_at[channel] - s.end_cursor;
          if ((s.end_exact != 0 && distance != 0) || distance > 1 || distance < -1) begin
            fail($sformatf("%s: hold-off end off by %0d", name, distance));
          end
        end
      end
      UwMiss: begin
        int expected;
        int cause;
        int run;
        int zero_blocks;
        int neither_blocks;
        int wrong[RuleNoForget+1];
        int wrong_cause;
        int carrier_last;
        longint distance;
        if (!v.missed || v.allocated || v.described || !rearm || rearm_known[channel]) begin
          fail({name, ": UW miss handling"});
        end
        carrier_last = (s.length - 4 * TailSymbols - int'(s.start)) / 4;
        for (int variant = RuleZeroData; variant <= RuleNoForget; variant++) begin
          search_rule(channel, v.visits, variant, wrong[variant], wrong_cause, run, zero_blocks,
                      neither_blocks);
        end
        search_rule(channel, v.visits, RuleRight, expected, cause, run, zero_blocks, neither_blocks);
        if (expected < 0) begin
          fail($sformatf("%s: miss on symbol %0d, before any end by the rules", name, v.visits - 1));
          return;
        end
        if (v.visits != expected + 1) begin
          fail($sformatf("%s: miss on symbol %0d, expected %0d", name, v.visits - 1, expected));
        end
        distance = cursor[channel] - (s.base + s.start + 4 * (longint'(expected) + 1));
        if (distance != 0) fail($sformatf("%s: cursor after the miss off by %0d", name, distance));
        if (s.kind != KindPlain) begin
          $display("%s: UW miss on symbol %0d (%s), %0d silent and %0d other blocks neither", name,
                   expected, cause == EndData ? "sixth data block" : cause == EndQuiet ?
                   "blocks that are not data" : cause == EndLimit ? "limit" : "hold ended",
                   zero_blocks, neither_blocks);
        end

        // Each case must reach the end it stands for
        unique case (s.kind)
          KindEarly: begin
            if (cause != EndData && cause != EndQuiet) fail({name, ": the data never ends the search by the rules"});
            else early_miss_count++;
          end
          // The carrier runs to the limit, or past it while its blocks read as a carrier. Noise
          // can make a few of them data, so the silence after the burst may end it by the rules.
          KindOneRail: begin
            if ((cause == EndData || cause == EndQuiet) && expected <= carrier_last) begin
              fail({name, ": the one-rail carrier ends the search early by the rules"});
            end else begin
              one_rail_count++;
            end
          end
          // The silent block neither counts nor ends the run, so the search ends on the data block
          // right after it (symbol 143) rather than on 127 or 223
          KindSilent: begin
            if (cause != EndData || zero_blocks == 0 || wrong[RuleZeroData] == expected ||
                wrong[RuleNeitherResets] == expected) begin
              fail({name, ": no silent block that the rule must neither count nor let end the run"});
            end else begin
              silent_count++;
            end
          end
          KindReturn: begin
            if (cause != EndQuiet) fail({name, ": the returning carrier does not end the search"});
            else return_count++;
          end
          KindNeither: begin
            if (cause != EndData || neither_blocks == 0 || wrong[RuleNeitherResets] == expected ||
                wrong[RuleNeitherData] == expected) begin
              fail({name, ": no block that the rule must neither count nor let end the run"});
            end else begin
              neither_count++;
            end
          end
          // Two blocks that are neither after the data must not end the search, the third must
          KindThird: begin
            if (cause != EndQuiet || wrong[RuleTwoQuiet] == expected) begin
              fail({name, ": the third block that is not data does not end the search alone"});
            end else begin
              third_count++;
            end
          end
          // The data blocks before the early load are forgotten, so the carrier after it holds
          KindLoaded: begin
            if (cause == EndQuiet || wrong[RuleNoForget] == expected) begin
              fail({name, ": the early load does not clear the data blocks seen"});
            end else begin
              loaded_count++;
            end
          end
          KindHoldData: begin
            if (cause != EndData || expected <= SearchLimitSymbol || wrong[RuleNoHold] != SearchLimitSymbol) begin
              fail({name, ": the data after the held carrier does not end the search by the rules"});
            end else begin
              hold_data_count++;
            end
          end
          KindHoldEnd: begin
            if (cause != EndHold || wrong[RuleNoHold] != SearchLimitSymbol) fail({name, ": the hold does not end the search"});
            else hold_end_count++;
          end
          default: ;
        endcase
      end
      default: begin
        if (v.missed || v.allocated || v.described || !rearm || !flushed || rearm_known[channel]) begin
          fail({name, ": early flush handling"});
        end
      end
    endcase
  endtask

  string  directory;
  longint cycles;

  initial begin
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    load(directory);
    foreach (scenario[index]) pending[scenario[index].channel].push_back(index);
    for (int channel = 0; channel < NumChannels; channel++) begin
      in_flight[channel] = 1'b0;
      header_timer[channel] = 0;
      start_next(channel);
    end
    gap = 8;
    since_issue = 0;
    next_channel = 0;
    symbol.valid = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    cycles = 0;
    while (finished < scenario.size() && cycles < WatchdogCycles) begin
      @(posedge clk_i);
      cycles++;
    end
    repeat (4000) @(posedge clk_i);
    if (finished < scenario.size())
      fail($sformatf("watchdog, %0d of %0d bursts finished", finished, scenario.size()));
    if (header.ready != '0) fail("a header result was left behind");
    if (stray_takes != 0)
      fail($sformatf("%0d header results taken outside a header wait", stray_takes));
    for (int group = 0; group < 2; group++) begin
      real rms;
      real bound;
      if (noisy_count[group] == 0) begin
        fail("no noisy bursts");
        continue;
      end
      rms   = $sqrt(square_sum[group] / noisy_count[group]);
      bound = 1.5 * mcrb_sum[group] / noisy_count[group];
      $display("TOA at %0d dB: %0d bursts, RMS %0.3f, 1.5 x MCRB %0.3f (1/64 symbol)",
               group == 0 ? 10 : 6, noisy_count[group], rms, bound);
      if (rms > bound) fail("TOA RMS above 1.5 x MCRB");
    end
    $display("TOA without noise: worst error %0.3f (1/64 symbol)", real'(clean_worst) / 1000.0);
    $display("TOA sweep over one symbol without noise: %0d bursts, worst error %0.3f, limit %0.3f",
             sweep_count, real'(sweep_worst) / 1000.0, SweepLimit);
    $display("Timing preset in the same sweep: worst error %0.3f, limit %0.3f", sweep_preset_worst,
             SweepLimit);
    if (sweep_count == 0) fail("no sweep bursts");
    if (real'(sweep_worst) / 1000.0 > SweepLimit) fail("TOA sweep error above the limit");
    if (sweep_preset_worst > SweepLimit) fail("timing preset sweep error above the limit");
    for (int group = 0; group < 5; group++) begin
      if (phase_count[group] == 0) begin
        fail("no carrier phase measured");
        continue;
      end
      $display("Carrier phase error at the header, %s: %0d bursts, RMS %0.2f, worst %0.2f degrees",
               group == 0 ? "no noise" : group == 1 ? "10 dB" : group == 2 ? "6 dB" :
               group == 3 ? "6 dB, 30 and 40 degrees at the UW" :
               "carrier drifting across the UW", phase_count[group],
               $sqrt(phase_square_sum[group] / phase_count[group]), phase_worst[group]);
    end
    $display("Early UW miss: %0d data runs ended early, %0d one-rail carriers ran to the limit or held",
             early_miss_count, one_rail_count);
    $display("UW after a data run: %0d found in the sixth data block, %0d on its last symbol",
             run_partial_count, run_complete_count);
    $display("Silent block in a data run: %0d searches ended on the data block after it",
             silent_count);
    $display("Data between carriers: %0d searches ended on the second carrier block",
             return_count);
    $display("Block that is neither in a data run: %0d searches ended on the sixth data block",
             neither_count);
    $display("Non-data blocks after data: %0d searches ended on the third, %0d after an early load",
             third_count, loaded_count);
    $display("Hold past the last candidate: %0d UWs found, %0d searches ended by data, %0d by the hold",
             hold_uw_count, hold_data_count, hold_end_count);
    $display("Preamble reference seeds: %0d UWs behind a carrier phase jump with the sent rotation",
             hold_seed_count);
    if (early_miss_count == 0 || one_rail_count == 0 || run_partial_count == 0 ||
        run_complete_count == 0 || silent_count == 0 || return_count == 0 ||
        neither_count == 0 || hold_uw_count == 0 || hold_data_count == 0 ||
        hold_end_count == 0 || hold_seed_count == 0 || third_count == 0 || loaded_count == 0) begin
      fail("search end cases not all run");
    end
    $display("UW window level: %0d search symbols, worst deviation %0.1f, limit %0.1f",
             level_checks, level_worst, LevelTolerance);
    if (level_checks == 0) fail("no window level checked");
    $display("%0d bursts in %0d cycles", finished, cycles);
    if (errors == 0) begin
      $display("PASS fsync");
    end else begin
      $display("FAIL fsync, %0d errors", errors);
    end
    $finish;
  end

endmodule
