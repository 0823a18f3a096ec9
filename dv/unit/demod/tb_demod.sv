// Demodulator unit testbench: NumPy bursts fed as the ingest would, frame sync stood in for

module tb_demod #(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
);
  import sw_pkg::*;
  import sw_demod_pkg::*;
  import sw_ctx_pkg::*;

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam longint SampleUnit = 64'd65536;
  localparam int MaxGap = 14;
  localparam int SettleSymbols = 64;
  localparam int DropDeadline = 200;
  localparam longint FreqTolerance = 64'd33554;  // 0.002 cycles per symbol
  localparam real TimingRmsLimit = 0.15;  // samples
  localparam int EsN0Tolerance = 6;  // 1.5 dB in quarter dB
  localparam int EsN0Floor = 72;  // 18 dB
  localparam real HeaderMeanLimit = 0.5;  // dB, mean against the reference estimator
  localparam real PreambleLimit = 1.0;  // dB, each burst's preamble moments against the reference
  localparam int PreambleFull = 80;  // symbols 16 to 95
  localparam int PreambleCompared = 72;
  localparam int LoadRecord = 98;  // symbol count after the load symbol
  localparam int PullStart = 64;
  localparam int PullEnd = 192;
  localparam real PullLimit = 10.0;  // degrees, mean absolute phase error
  localparam int PreambleSymbols = 256;
  localparam longint ReportFreqLimit = 64'd83886;  // 0.5 % of the symbol rate
  localparam real UwPhaseLimit = 45.0;  // degrees from the nearest rotation
  localparam int GearPoints[3] = '{1, 32, 96};
  localparam string ConstantSets[2] = '{"zeros_", "ones_"};
  localparam int FollowRecords = 1024;
  localparam longint FollowModelTolerance = 64'd6554;  // 0.05 FFT bin
  localparam longint FollowTolerance = 64'd32768;  // 0.25 FFT bin at the end
  localparam longint SeedTolerance = 64'd46603;  // 1 degree

  typedef struct {
    longint samples;
    longint base_offset;
    longint detect;
    longint track_start;
    longint coarse;
    longint freq;
    longint phase;
    longint t0;
    int uw_select;
    int symbols;
    int data_start;
    int drop;
    int flush;
    int esn0;
    int ideal_errors;
    int max_errors;
    longint kick;
    int error_start;
    int run_end;
    int data_block;
  } config_t;

  typedef struct {
    bit active;
    bit done;
    bit in_flight;
    bit first;
    bit flush_issued;
    bit found;
    longint cursor;
    int records;
    int symbol;
    ctx_t ctx;
    step_t step;
    ctx_t issued_ctx;
    acq_result_t issued_init;
    longint issued_base;
  } state_t;

  typedef struct {
    int errors;
    int bits;
    int false_drops;
    int drop_symbol;
    real timing_square;
    real timing_sum;
    int timing_count;
    real run_timing;
    longint freq_error;
    int esn0;
    bit esn0_seen;
    int header_esn0;
    bit header_seen;
    preamble_moments_t header_preamble;
    int early_esn0;
    bit early_seen;
    int soft_sum;
    int soft_count;
    bit finished;
    bit hold_seen;
    longint hold_freq_error;
    longint hold_phase_error;
    real pull_sum;
    int pull_count;
    bit uw_reached;
    int uw_symbol_count;
    longint uw_freq_error;
    longint uw_phase_error;
    longint uw_first_error;
    longint uw_error_sum;
    int uw_error_count;
    longint uw_half_sum;
    int uw_half_count;
    bit seen_hold;
    int seen_count;
    longint seen_phase;
    longint gear_phase[3];
    longint gear_freq[3];
  } result_t;

  logic clk;
  logic rst_n;
  int failures;
  int cycle;

  config_t cfg[NumChannels];
  int sample_i[NumChannels][$];
  int sample_q[NumChannels][$];
  int bit_a[NumChannels][$];
  int bit_b[NumChannels][$];
  state_t state[NumChannels];
  result_t result[NumChannels];
  symbol_t alone[$];
  symbol_t together[$];
  bit recording_alone;
  bit late_set;
  bit follow_set;
  longint follow_total[NumChannels][FollowRecords];
  bit follow_seen[NumChannels][FollowRecords];
  bit follow_seeded[NumChannels][FollowRecords];
  logic [sw_fsync_pkg::ReferenceWidth-1:0] follow_seed[NumChannels][FollowRecords];
  longint follow_phase[NumChannels][FollowRecords];
  longint seed_worst;
  int seed_count;
  bit esn0_checked = 1'b1;
  int trace_channel = -1;

  sw_issue_if #(.NumChannels(NumChannels)) issue ();
  sw_symbol_if #(.NumChannels(NumChannels)) symbol ();

  sw_demod #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .issue (issue.sink),
      .symbol(symbol.source)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 64'd40_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      $display("FAIL demod: watchdog, no verdict after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    failures++;
    if (failures < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Vectors
  task automatic load_vectors(input string prefix);
    string directory;
    int handle;
    int count;
    int value_a;
    int value_b;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    handle = $fopen({directory, "/", prefix, "channels.txt"}, "r");
    if (handle == 0) $fatal(1, "no %schannels.txt in %s", prefix, directory);
    void'($fscanf(handle, "%d", count));
    if (count != NumChannels) $fatal(1, "vectors are for %0d channels", count);
    for (int channel = 0; channel < NumChannels; channel++) begin
      void'($fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          cfg[channel].samples,
          cfg[channel].base_offset,
          cfg[channel].detect,
          cfg[channel].track_start,
          cfg[channel].coarse,
          cfg[channel].freq,
          cfg[channel].phase,
          cfg[channel].t0,
          cfg[channel].uw_select,
          cfg[channel].symbols,
          cfg[channel].data_start,
          cfg[channel].drop,
          cfg[channel].flush,
          cfg[channel].esn0,
          cfg[channel].ideal_errors,
          cfg[channel].max_errors,
          cfg[channel].kick,
          cfg[channel].error_start,
          cfg[channel].run_end,
          cfg[channel].data_block
      ));
    end
    $fclose(handle);
    for (int channel = 0; channel < NumChannels; channel++) begin
      sample_i[channel].delete();
      sample_q[channel].delete();
      bit_a[channel].delete();
      bit_b[channel].delete();
      handle = $fopen($sformatf("%s/%ssamples_%0d.txt", directory, prefix, channel), "r");
      for (longint index = 0; index < cfg[channel].samples; index++) begin
        void'($fscanf(handle, "%d %d", value_a, value_b));
        sample_i[channel].push_back(value_a);
        sample_q[channel].push_back(value_b);
      end
      $fclose(handle);
      handle = $fopen($sformatf("%s/%sbits_%0d.txt", directory, prefix, channel), "r");
      for (int index = 0; index < cfg[channel].symbols; index++) begin
        void'($fscanf(handle, "%d %d", value_a, value_b));
        bit_a[channel].push_back(value_a);
        bit_b[channel].push_back(value_b);
      end
      $fclose(handle);
    end
  endtask

  function automatic state_t cleared();
    state_t value;
    value.active = 1'b0;
    value.done = 1'b0;
    value.in_flight = 1'b0;
    value.first = 1'b0;
    value.flush_issued = 1'b0;
    value.found = 1'b0;
    value.cursor = 0;
    value.records = 0;
    value.symbol = 0;
    value.ctx = '0;
    value.step = '0;
    value.issued_ctx = '0;
    value.issued_init = '0;
    value.issued_base = 0;
    return value;
  endfunction

  function automatic void start_channel(int channel);
    state[channel] = cleared();
    state[channel].active = 1'b1;
    state[channel].first = 1'b1;
    state[channel].cursor = cfg[channel].track_start - cfg[channel].base_offset;
    state[channel].step.need = StepWidth'(IssueSamples);
    result[channel] = '{default: 0};
    for (int count = 0; count < FollowRecords; count++) begin
      follow_seen[channel][count] = 1'b0;
      follow_seeded[channel][count] = 1'b0;
    end
  endfunction

  // Frame sync stand-in: UW found once tau reaches the first symbol after the UW. The rotation
  // and the carrier move for the new tau come from the true carrier, and the timing preset from
  // the true symbol instants.
  function automatic void find_uw(int channel, symbol_t record, longint tau);
    longint instant;
    longint next_symbol;
    longint advance;
    longint nco;
    longint total_freq;
    longint true_phase;
    longint rotation;
    longint move;
    next_symbol = (tau + 2 * SampleUnit - cfg[channel].t0 + 4 * SampleUnit - 1) / (4 * SampleUnit);
    instant = cfg[channel].t0 + 4 * SampleUnit * next_symbol;
    advance = instant / SampleUnit - 2 - (record.base_count - cfg[channel].base_offset);
    nco = {record.ctx.carrier.phase, record.ctx.carrier.phase_fraction};
    total_freq = cfg[channel].coarse + longint'(record.ctx.carrier.freq);
    true_phase = cfg[channel].phase + (cfg[channel].freq * tau) / (4 * SampleUnit);
    rotation = (((true_phase - nco) % (64'd1 << 24) + (64'd1 << 24) + (64'd1 << 21)) >> 22) & 3;
    move = instant - tau - 4 * SampleUnit;
    // In the third set the stand-in also takes out the residual angle, as frame sync does, and
    // without the load the frequency and walk measured across the UW
    if (late_set && result[channel].uw_error_count > 0) begin
      longint half_walk;
      half_walk = 0;
      if (!record.ctx.carrier.loaded && result[channel].uw_half_count > 0) begin
        half_walk = wrap_cycle(uw_mean_error(channel) - result[channel].uw_first_error -
                               result[channel].uw_half_sum / longint'(result[channel].uw_half_count));
        state[channel].ctx.carrier.freq = record.ctx.carrier.freq - FreqWidth'(half_walk / 16);
      end
      nco = nco - uw_mean_error(channel) - (2 * half_walk - (2 * half_walk) / 64) +
          (total_freq * move) / (4 * SampleUnit) + cfg[channel].kick;
    end else begin
      nco = nco + (rotation << 22) + (total_freq * move) / (4 * SampleUnit) + cfg[channel].kick;
    end
    state[channel].ctx.carrier.phase = nco[23:8];
    state[channel].ctx.carrier.phase_fraction = nco[7:0];
    state[channel].ctx.timing.mu = MuWidth'(instant % SampleUnit);
    state[channel].ctx.fsync.uw_found = 1'b1;
    state[channel].step.advance = StepWidth'(advance);
    state[channel].step.fetch_offset = '0;
    state[channel].step.need = StepWidth'(IssueSamples);
    state[channel].found = 1'b1;
    state[channel].symbol = int'(next_symbol);
    if (advance < 0 || advance > 15)
      fail($sformatf("channel %0d preset advance %0d", channel, advance));
  endfunction

  // NCO phase against the true carrier at tau, in 2^-24 cycle from -1/2 to 1/2 cycle
  function automatic longint phase_error(int channel, symbol_t record, longint tau);
    longint nco;
    longint true_phase;
    longint difference;
    nco = {record.ctx.carrier.phase, record.ctx.carrier.phase_fraction};
    true_phase = cfg[channel].phase + (cfg[channel].freq * tau) / (4 * SampleUnit);
    difference = (nco - true_phase) % (64'd1 << 24);
    if (difference < 0) difference += 64'd1 << 24;
    if (difference >= (64'd1 << 23)) difference -= 64'd1 << 24;
    return difference;
  endfunction

  function automatic longint wrap_cycle(longint value);
    longint wrapped;
    wrapped = value % (64'd1 << 24);
    if (wrapped < 0) wrapped += 64'd1 << 24;
    if (wrapped >= (64'd1 << 23)) wrapped -= 64'd1 << 24;
    return wrapped;
  endfunction

  // Mean NCO error over the UW, which is the phase the UW correlation sees
  function automatic longint uw_mean_error(int channel);
    return result[channel].uw_first_error +
        result[channel].uw_error_sum / longint'(result[channel].uw_error_count);
  endfunction

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  // One record back from the demodulator
  function automatic void take_record(int channel, symbol_t record);
    longint tau;
    int n;
    if (!state[channel].in_flight) begin
      fail($sformatf("channel %0d record without issue", channel));
      return;
    end
    state[channel].in_flight = 1'b0;
    // Frame sync section and init are the stand-ins' own, the rest must not depend on the load
    if (channel == 0) begin
      symbol_t own;
      own = record;
      own.ctx.fsync = '0;
      own.init = '0;
      if (recording_alone) alone.push_back(own);
      else together.push_back(own);
    end

    if (longint'(record.base_count) != state[channel].issued_base)
      fail($sformatf("channel %0d base_count", channel));
    if (record.ctx.fsync != state[channel].issued_ctx.fsync)
      fail($sformatf("channel %0d fsync section changed", channel));
    if (record.first != state[channel].first) fail($sformatf("channel %0d first flag", channel));
    if (record.flush != state[channel].flush_issued)
      fail($sformatf("channel %0d flush flag", channel));
    if (record.flush) begin
      if (record.ctx != state[channel].issued_ctx)
        fail($sformatf("channel %0d flush changed the context", channel));
      state[channel].done = 1'b1;
      result[channel].finished = 1'b1;
      return;
    end
    if (record.init != state[channel].issued_init) begin
      fail($sformatf("channel %0d init not passed through", channel));
    end
    if (record.tau_position[CountWidth+MuWidth-1:MuWidth] != record.base_count + 2) begin
      fail($sformatf("channel %0d tau sample", channel));
    end

    state[channel].first = 1'b0;
    state[channel].records++;
    state[channel].ctx  = record.ctx;
    state[channel].step = record.step;
    // The first symbol's frame sync section is noise, and frame sync starts with no UW found and
    // no data block seen. Its count of data blocks seen is set from the channel's first symbol
    // after a data block.
    if (state[channel].records == 1) begin
      state[channel].ctx.fsync.uw_found = 1'b0;
      state[channel].ctx.fsync.blocks.data_seen = '0;
    end
    if (cfg[channel].data_block >= 0 &&
        int'(record.ctx.carrier.symbol_count) >= cfg[channel].data_block) begin
      state[channel].ctx.fsync.blocks.data_seen = 1;
    end
    tau = longint'(record.tau_position) - (cfg[channel].base_offset << 16);

    // Total loop frequency of every record while a follow channel searches
    if (follow_set && !state[channel].found && int'(record.ctx.carrier.symbol_count) < FollowRecords) begin
      follow_total[channel][int'(record.ctx.carrier.symbol_count)] = cfg[channel].coarse +
          longint'(record.ctx.carrier.freq);
      follow_seen[channel][int'(record.ctx.carrier.symbol_count)] = 1'b1;
      follow_seeded[channel][int'(record.ctx.carrier.symbol_count)] = record.seed.valid;
      follow_seed[channel][int'(record.ctx.carrier.symbol_count)] = record.seed.angle;
      follow_phase[channel][int'(record.ctx.carrier.symbol_count)] =
          longint'({record.ctx.carrier.phase, record.ctx.carrier.phase_fraction});
    end

    // The loop holds from the symbol after data_seen is set
    if (!state[channel].found && record.ctx.carrier.score.preamble.data_seen && !result[channel].seen_hold) begin
      result[channel].seen_hold  = 1'b1;
      result[channel].seen_count = int'(record.ctx.carrier.symbol_count);
      result[channel].seen_phase = phase_error(channel, record, tau);
    end

    if (!state[channel].found && int'(record.ctx.carrier.symbol_count) == LoadRecord) begin
      result[channel].hold_seen = 1'b1;
      result[channel].hold_freq_error = cfg[channel].coarse + longint'(record.ctx.carrier.freq) -
          cfg[channel].freq;
      result[channel].hold_phase_error = phase_error(channel, record, tau);
    end

    if (trace_channel == channel) begin
      $display("trace %0d: count %0d found %0d seen %0d score %0d since_uw %0d phase %.1f freq %.2e",
               channel, record.ctx.carrier.symbol_count, state[channel].found,
               record.ctx.carrier.score.preamble.data_seen, record.ctx.carrier.score.preamble.data_score,
               record.ctx.carrier.moment_count,
               real'(phase_error(channel, record, tau)) * 360.0 / 16777216.0,
               real'(cfg[channel].coarse + longint'(record.ctx.carrier.freq) - cfg[channel].freq) / 16777216.0);
    end
    if (state[channel].found) begin
      n = state[channel].symbol;
      // Phase and frequency after the preset, and at the ends of the entry and recover gears
      for (int point = 0; point < 3; point++) begin
        if (int'(record.ctx.carrier.moment_count) == GearPoints[point]) begin
          result[channel].gear_phase[point] = phase_error(channel, record, tau);
          result[channel].gear_freq[point] = cfg[channel].coarse +
              longint'(record.ctx.carrier.freq) - cfg[channel].freq;
        end
      end
      if (n - cfg[channel].data_start >= PullStart && n - cfg[channel].data_start < PullEnd) begin
        real degrees;
        degrees = real'(phase_error(channel, record, tau)) * 360.0 / 16777216.0;
        result[channel].pull_sum += (degrees < 0.0) ? -degrees : degrees;
        result[channel].pull_count++;
      end
      // A record carries the reading over the moments before its own symbol
      // The plain moments alone over the first symbols after the UW
      if (record.ctx.carrier.moment_count >= 2 && record.ctx.carrier.moment_count <= EqualizerDelay) begin
        if (!result[channel].early_seen || int'(record.esn0) < result[channel].early_esn0) begin
          result[channel].early_esn0 = int'(record.esn0);
        end
        result[channel].early_seen = 1'b1;
      end
      if (int'(record.ctx.carrier.moment_count) == HeaderSymbols + 1) begin
        result[channel].header_esn0 = int'(record.esn0);
        result[channel].header_seen = 1'b1;
        result[channel].header_preamble = record.ctx.carrier.preamble_moments;
      end
      if (n < cfg[channel].symbols && (cfg[channel].drop < 0 || n < cfg[channel].drop)) begin
        if (n >= cfg[channel].error_start &&
            (cfg[channel].run_end < 0 || n < cfg[channel].run_end)) begin
          result[channel].errors += int'((record.decision.i < 0) != (bit_a[channel][n] != 0));
          result[channel].errors += int'((record.decision.q < 0) != (bit_b[channel][n] != 0));
          result[channel].bits += 2;
        end
        result[channel].soft_sum += magnitude(
            int'(record.decision.i)
        ) + magnitude(
            int'(record.decision.q)
        );
        result[channel].soft_count += 2;
        if (!record.locked) result[channel].false_drops++;
        // A constant carrier carries no timing, so the loop coasts and only its error at the end
        // of the run is printed
        if (n - cfg[channel].data_start >= SettleSymbols && cfg[channel].run_end < 0) begin
          real error;
          error = real'(tau - cfg[channel].t0 - 4 * SampleUnit * n) / real'(SampleUnit);
          result[channel].timing_square += error * error;
          result[channel].timing_sum += error;
          result[channel].timing_count++;
        end
        if (n == cfg[channel].run_end - 1) begin
          result[channel].run_timing = real'(tau - cfg[channel].t0 - 4 * SampleUnit * n) / real'(SampleUnit);
        end
        if (n == cfg[channel].symbols - 1) begin
          result[channel].esn0 = int'(record.esn0);
          result[channel].esn0_seen = 1'b1;
          result[channel].freq_error = cfg[channel].coarse + longint'(record.ctx.carrier.freq) - cfg[channel].freq;
          result[channel].finished = 1'b1;
        end
      end else if (cfg[channel].drop >= 0 && n >= cfg[channel].drop && !record.locked) begin
        result[channel].drop_symbol = n;
        result[channel].finished = 1'b1;
        state[channel].done = 1'b1;
      end
      state[channel].symbol++;
      if (state[channel].symbol >= cfg[channel].symbols) state[channel].done = 1'b1;
    end else if (tau >= cfg[channel].t0 + 4 * SampleUnit * cfg[channel].data_start) begin
      result[channel].uw_reached = 1'b1;
      result[channel].uw_symbol_count = int'(record.ctx.carrier.symbol_count);
      result[channel].uw_freq_error = cfg[channel].coarse + longint'(record.ctx.carrier.freq) -
          cfg[channel].freq;
      result[channel].uw_phase_error = phase_error(channel, record, tau);
      find_uw(channel, record, tau);
    end else if (tau >= cfg[channel].t0 + 4 * SampleUnit * PreambleSymbols) begin
      longint error;
      error = phase_error(channel, record, tau);
      if (result[channel].uw_error_count == 0) result[channel].uw_first_error = error;
      result[channel].uw_error_sum += wrap_cycle(error - result[channel].uw_first_error);
      result[channel].uw_error_count++;
      if (tau < cfg[channel].t0 + 4 * SampleUnit * (PreambleSymbols + UwSymbols / 2)) begin
        result[channel].uw_half_sum += wrap_cycle(error - result[channel].uw_first_error);
        result[channel].uw_half_count++;
      end
    end

    state[channel].cursor += longint'(state[channel].step.advance) + longint'(state[channel].step.fetch_offset);
    if (state[channel].cursor + IssueSamples > cfg[channel].samples) state[channel].done = 1'b1;
  endfunction

  function automatic acq_result_t init_of(int channel);
    acq_result_t init;
    init.coarse_freq = FreqWidth'(cfg[channel].coarse);
    init.detect_count = CountWidth'(cfg[channel].detect);
    init.uw_select = 2'(cfg[channel].uw_select);
    init.sym_rate = 32'd256000;
    return init;
  endfunction


  // Record monitor
  always @(posedge clk) begin
    if (rst_n && symbol.valid) begin
      take_record(int'(symbol.channel), symbol.symbol);
    end
  end

  // Ingest stand-in: round robin over channels with nothing in flight, at least 8 cycles apart
  task automatic drive(input int max_cycles);
    int gap;
    int next;
    int channel;
    gap  = 0;
    next = 0;
    for (int run = 0; run < max_cycles; run++) begin
      bit busy;
      @(negedge clk);
      issue.valid = 1'b0;
      gap++;
      busy = 1'b0;
      for (int scan = 0; scan < NumChannels; scan++) begin
        if (state[scan].active && (!state[scan].done || state[scan].in_flight)) busy = 1'b1;
      end
      if (!busy) break;
      if (gap < 8 + int'($urandom_range(0, MaxGap - 8))) continue;
      for (int scan = 0; scan < NumChannels; scan++) begin
        channel = (next + scan) % NumChannels;
        if (state[channel].active && !state[channel].done && !state[channel].in_flight) begin
          issue_symbol(channel);
          next = channel + 1;
          gap  = 0;
          break;
        end
      end
    end
    @(negedge clk);
    issue.valid = 1'b0;
  endtask

  task automatic issue_symbol(int channel);
    ctx_t ctx;
    logic [$bits(ctx_t)-1:0] noise;
    longint start;
    ctx = state[channel].ctx;
    if (state[channel].first) begin
      for (int word = 0; word < $bits(ctx_t); word += 32) begin
        noise = (noise << 32) | $bits(ctx_t)'($urandom);
      end
      ctx = ctx_t'(noise);
    end
    state[channel].flush_issued = (cfg[channel].flush >= 0 && state[channel].records == cfg[channel].flush);
    start = state[channel].cursor + longint'(state[channel].step.fetch_offset);
    issue.valid = 1'b1;
    issue.channel = ChannelIndexWidth'(channel);
    issue.first = state[channel].first;
    issue.flush = state[channel].flush_issued;
    issue.base_count = CountWidth'(cfg[channel].base_offset + start);
    state[channel].issued_init = state[channel].first ? init_of(channel) :
        acq_result_t'({$urandom, $urandom, $urandom, $urandom});
    issue.init = state[channel].issued_init;
    issue.ctx = ctx;
    for (int index = 0; index < IssueSamples; index++) begin
      if (state[channel].flush_issued) begin
        issue.samples[index] = sample_t'($urandom);
      end else begin
        issue.samples[index].i = SampleWidth'(sample_i[channel][start+index]);
        issue.samples[index].q = SampleWidth'(sample_q[channel][start+index]);
      end
    end
    state[channel].issued_ctx  = ctx;
    state[channel].issued_base = cfg[channel].base_offset + start;
    state[channel].in_flight   = 1'b1;
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    issue.valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (symbol.valid) fail("symbol valid in reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    rst_n = 1'b0;
    issue.valid = 1'b0;
    recording_alone = 1'b0;
    late_set = 1'b0;
    for (int channel = 0; channel < NumChannels; channel++) state[channel] = cleared();
    if ($test$plusargs("esn0_sweep")) begin
      reset_dut(4);
      run_sweep();
      $finish;
    end
    void'($value$plusargs("trace=%d", trace_channel));
    if ($test$plusargs("late_detection")) begin
      reset_dut(4);
      run_late();
      $finish;
    end
    if ($test$plusargs("late_sweep")) begin
      reset_dut(4);
      run_late_sweep();
      $finish;
    end
    if ($test$plusargs("follow")) begin
      reset_dut(4);
      run_follow();
      $display("%s demod carrier follow, %0d errors", (failures == 0) ? "PASS" : "FAIL", failures);
      $finish;
    end
    load_vectors("");
    reset_dut(4);

    // Channel 0 alone
    recording_alone = 1'b1;
    start_channel(0);
    drive(2000000);
    recording_alone = 1'b0;
    $display("channel 0 alone: %0d records", alone.size());

    // Reset with symbols of channel 1 in flight, then nothing may come out
    start_channel(1);
    drive(400);
    reset_dut(3);
    for (int channel = 0; channel < NumChannels; channel++) state[channel] = cleared();
    repeat (60) begin
      @(negedge clk);
      if (symbol.valid) fail("symbol after reset");
    end

    // All channels interleaved
    for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
    drive(20000000);

    // Checks
    if (alone.size() != together.size()) begin
      fail($sformatf(
           "channel 0 gave %0d records alone, %0d interleaved", alone.size(), together.size()));
    end else begin
      foreach (alone[index]) begin
        if (alone[index] != together[index]) begin
          fail($sformatf("channel 0 record %0d differs when interleaved", index));
          break;
        end
      end
    end
    for (int channel = 0; channel < NumChannels; channel++) check_channel(channel);

    // Edge of the acquisition range and phase kicks at the UW
    load_vectors("edge_");
    for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
    drive(20000000);
    $display("edge set");
    for (int channel = 0; channel < NumChannels; channel++) check_channel(channel);

    // Coarse frequency 1.3 to 2.5 FFT bins off, tracking from inside the preamble
    load_vectors("coarse_");
    for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
    drive(20000000);
    $display("coarse set");
    for (int channel = 0; channel < NumChannels; channel++) check_channel(channel);

    // Payloads of 0x00 and of 0xFF bytes, a constant carrier after the header
    foreach (ConstantSets[set]) begin
      load_vectors(ConstantSets[set]);
      for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
      drive(20000000);
      $display("%sset", ConstantSets[set]);
      for (int channel = 0; channel < NumChannels; channel++) check_channel(channel);
    end

    run_header_sets();
    run_follow();
    if (failures == 0) begin
      $display("PASS demod unit, %0d channels", NumChannels);
    end else begin
      $display("FAIL demod unit, %0d errors", failures);
    end
    $finish;
  end

  // Frequency and phase at the hold against four standard deviations of the two-block estimate
  task automatic check_hold(int channel);
    real snr;
    real freq_sigma;
    real phase_sigma;
    real freq_error;
    real phase_error_cycles;
    snr = (cfg[channel].esn0 < 0) ? 1.0e4 : $pow(10.0, real'(cfg[channel].esn0) / 40.0);
    phase_sigma = $sqrt(1.0 / (64.0 * snr)) / (2.0 * 3.141592653589793);
    freq_sigma = $sqrt(2.0) * phase_sigma / 64.0;
    phase_sigma = $sqrt(phase_sigma * phase_sigma + 16.5 * 16.5 * freq_sigma * freq_sigma);
    freq_error = real'(result[channel].hold_freq_error) / 16777216.0;
    phase_error_cycles = real'(result[channel].hold_phase_error) / 16777216.0;
    $display("channel %0d: at the hold frequency error %.2e cycle/symbol (sigma %.2e), phase error %.1f degrees (sigma %.1f)",
             channel, freq_error, freq_sigma, phase_error_cycles * 360.0, phase_sigma * 360.0);
    if (!result[channel].hold_seen) begin
      fail($sformatf("channel %0d never reached the hold", channel));
      return;
    end
    if ((freq_error < 0.0 ? -freq_error : freq_error) > 4.0 * freq_sigma + 1.0e-5)
      fail($sformatf("channel %0d frequency at the hold", channel));
    if ((phase_error_cycles < 0.0 ? -phase_error_cycles : phase_error_cycles) > 4.0 * phase_sigma + 0.002)
      fail($sformatf("channel %0d phase at the hold", channel));
  endtask

  function automatic bit vectors_exist(input string prefix);
    string directory;
    int handle;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    handle = $fopen({directory, "/", prefix, "channels.txt"}, "r");
    if (handle == 0) return 1'b0;
    $fclose(handle);
    return 1'b1;
  endfunction

  // Detection late in the preamble
  task automatic run_late();
    load_vectors("late_");
    late_set = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
    drive(20000000);
    for (int channel = 0; channel < NumChannels; channel++) check_channel(channel);
    if (failures == 0) begin
      $display("PASS demod late detection, %0d channels", NumChannels);
    end else begin
      $display("FAIL demod late detection, %0d errors", failures);
    end
  endtask

  // Detection points over the whole preamble, noise-free and at 10 dB
  task automatic run_late_sweep();
    int sets;
    int earlier;
    int failed;
    sets = 0;
    failed = 0;
    late_set = 1'b1;
    // The sweep is about lock, the Es/N0 reading at the edge of the range has its own sweep
    esn0_checked = 1'b0;
    while (vectors_exist($sformatf("latesweep%0d_", sets))) begin
      load_vectors($sformatf("latesweep%0d_", sets));
      for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
      drive(20000000);
      for (int channel = 0; channel < NumChannels; channel++) begin
        earlier = failures;
        check_channel(channel);
        if (failures != earlier) failed++;
      end
      sets++;
    end
    if (sets == 0) fail("no late sweep vectors");
    $display("late sweep: %0d bursts, %0d failed", sets * NumChannels, failed);
    if (failures == 0) begin
      $display("PASS demod late sweep, %0d channels", NumChannels);
    end else begin
      $display("FAIL demod late sweep, %0d errors", failures);
    end
  endtask

  // Es/N0 sweep at the edge of the range, with the spread per level
  task automatic run_sweep();
    int total[int];
    int error_sum[int];
    int error_square[int];
    int lowest[int];
    int highest[int];
    int outside[int];
    int sets;
    sets = 0;
    while (vectors_exist($sformatf("sweep%0d_", sets))) begin
      load_vectors($sformatf("sweep%0d_", sets));
      for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
      drive(20000000);
      for (int channel = 0; channel < NumChannels; channel++) begin
        int level;
        int error;
        check_channel(channel);
        level = cfg[channel].esn0;
        error = result[channel].esn0 - level;
        if (!total.exists(level)) begin
          total[level] = 0;
          error_sum[level] = 0;
          error_square[level] = 0;
          lowest[level] = error;
          highest[level] = error;
          outside[level] = 0;
        end
        total[level]++;
        error_sum[level] += error;
        error_square[level] += error * error;
        if (error < lowest[level]) lowest[level] = error;
        if (error > highest[level]) highest[level] = error;
        if ((level > 80) ? (result[channel].esn0 < EsN0Floor) :
            (error > EsN0Tolerance || error < -EsN0Tolerance)) begin
          outside[level]++;
        end
      end
      sets++;
    end
    if (sets == 0) fail("no Es/N0 sweep vectors");
    foreach (total[level]) begin
      real mean;
      real variance;
      mean = real'(error_sum[level]) / total[level];
      variance = real'(error_square[level]) / total[level] - mean * mean;
      if (variance < 0.0) variance = 0.0;
      $display("sweep %.2f dB: %0d bursts, reading minus true mean %.2f dB, sd %.2f dB, from %.2f to %.2f dB, %0d outside the tolerance",
               real'(level) / 4.0, total[level], mean / 4.0,
               $sqrt(variance) / 4.0,
               real'(lowest[level]) / 4.0, real'(highest[level]) / 4.0, outside[level]);
    end
    if (failures == 0) begin
      $display("PASS demod Es/N0 sweep, %0d channels", NumChannels);
    end else begin
      $display("FAIL demod Es/N0 sweep, %0d errors", failures);
    end
  endtask

  // Es/N0 of preamble moments, (S_I^2 + S_Q^2) / (n S_2 - S_I^2 - S_Q^2) in dB
  function automatic real preamble_reading(preamble_moments_t moments);
    real signal;
    real noise;
    signal = real'(moments.sum_i) ** 2 + real'(moments.sum_q) ** 2;
    noise = real'(moments.count) * real'(moments.square) - signal;
    if (moments.count == 0 || noise <= 0.0) return -99.0;
    return 10.0 * $log10(signal / noise);
  endfunction

  // Es/N0 after the header, which a hdr_fail report carries, pooled from the header and the
  // preamble moments. One reading scatters by about 0.5 dB, so each is compared with the
  // reference estimator's reading and the mean difference is checked. The preamble moments alone
  // are compared burst by burst, since the reference takes them on the block's own instants. At
  // these small offsets only the plain moments read right this early, because the equalized ones
  // still carry the noise of the taps' first updates.
  task automatic run_header_sets();
    string directory;
    int handle;
    int sets;
    int bursts;
    int full;
    real reference;
    real preamble_reference;
    real preamble;
    real difference;
    real difference_sum;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    sets = 0;
    bursts = 0;
    full = 0;
    difference_sum = 0.0;
    while (vectors_exist($sformatf("header%0d_", sets))) begin
      load_vectors($sformatf("header%0d_", sets));
      for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
      drive(20000000);
      $display("header%0d_ set", sets);
      handle = $fopen($sformatf("%s/header%0d_esn0.txt", directory, sets), "r");
      if (handle == 0) $fatal(1, "no header%0d_esn0.txt in %s", sets, directory);
      for (int channel = 0; channel < NumChannels; channel++) begin
        check_channel(channel);
        void'($fscanf(handle, "%f %f", reference, preamble_reference));
        if (!result[channel].header_seen) begin
          fail($sformatf("channel %0d no Es/N0 after the header", channel));
          continue;
        end
        difference = real'(result[channel].header_esn0) / 4.0 - reference;
        $display("channel %0d: Es/N0 after the header %.2f dB, reference %.2f dB, sent %.2f dB",
                 channel, real'(result[channel].header_esn0) / 4.0, reference,
                 real'(cfg[channel].esn0) / 4.0);
        difference_sum += difference;
        bursts++;

        // Preamble moments against the reference's on the same instants. The reference turns by
        // the true carrier and the block by its loop, whose wander in the pull-in gear lowers the
        // block's reading by up to about 0.9 dB at 8 dB.
        preamble = preamble_reading(result[channel].header_preamble);
        $display("channel %0d: preamble moments over %0d symbols %.2f dB, reference %.2f dB over %0d",
                 channel, result[channel].header_preamble.count, preamble, preamble_reference,
                 PreambleFull);
        if (int'(result[channel].header_preamble.count) >= PreambleCompared) begin
          full++;
          if (preamble > preamble_reference + PreambleLimit ||
              preamble < preamble_reference - PreambleLimit)
            fail($sformatf("channel %0d preamble moments %.2f dB against %.2f dB", channel, preamble,
                           preamble_reference));
        end
      end
      $fclose(handle);
      sets++;
    end
    if (bursts == 0) begin
      fail("no header Es/N0 readings");
      return;
    end
    $display("header Es/N0: %0d bursts, mean reading minus reference %.2f dB", bursts,
             difference_sum / bursts);
    // A stop on noise is rare at 8 dB and above. The UW of a burst detected late in these sets
    // stops the sums a few symbols before symbol 95.
    if (full < bursts - bursts / 4)
      fail($sformatf("preamble moments over %0d symbols or more on only %0d of %0d bursts",
                     PreambleCompared, full, bursts));
    if (difference_sum / bursts > HeaderMeanLimit || difference_sum / bursts < -HeaderMeanLimit)
      fail($sformatf("header Es/N0 mean %.2f dB off the reference", difference_sum / bursts));
  endtask

  // Carrier follow while the search holds: the tracked carrier gives way to another one near
  // tracked symbol 360, and the stand-in never finds a UW. The loop frequency after the load and
  // after every follow block must match the floating-point receiver's on the same samples, and
  // it must end on the new carrier. A record carries a preamble reference seed exactly where the
  // receiver takes one. The seed is a block angle against the loop NCO, so it is compared as a
  // carrier phase, with the NCO phase added on both sides, because a loop that held without the
  // load drifts from the receiver's by the integral of their small frequency difference. The
  // second set holds a guard across a half and next bursts 10 and 16 dB stronger that run on
  // into their UW and data. In the third the tracked carrier turns to data before the load and
  // frame sync shows a data block, so the loop follows from symbol 113 on and must reach the
  // next carrier before symbol 305.
  task automatic run_follow();
    run_follow_set("follow_");
    run_follow_set("follow_cases_");
    run_follow_set("follow_early_");
  endtask

  task automatic run_follow_set(string prefix);
    string directory;
    int handle;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    load_vectors(prefix);
    follow_set = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) start_channel(channel);
    drive(20000000);
    follow_set = 1'b0;
    $display("%sset", prefix);
    handle = $fopen({directory, "/", prefix, "expected.txt"}, "r");
    if (handle == 0) $fatal(1, "no %sexpected.txt in %s", prefix, directory);
    seed_worst = 0;
    seed_count = 0;
    for (int channel = 0; channel < NumChannels; channel++) check_follow(handle, channel);
    $fclose(handle);
    $display("follow seeds: %0d, worst phase %.3f degrees from the receiver's",
             seed_count, real'(seed_worst) * 360.0 / 16777216.0);
    if (seed_count == 0) fail("no follow seeds");
  endtask

  function automatic longint distance(longint a, longint b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Seed of one follow point against the receiver's, angles in 2^-24 cycle and -1 for none
  task automatic check_seed(int channel, int count, longint expected, longint expected_phase);
    longint error;
    if (follow_seeded[channel][count] != (expected >= 0)) begin
      fail($sformatf("channel %0d seed %0d at symbol count %0d, receiver %0d", channel,
                     follow_seeded[channel][count], count, expected >= 0));
      return;
    end
    if (expected < 0) return;
    error = (longint'(follow_seed[channel][count]) << (24 - sw_fsync_pkg::ReferenceWidth)) +
        follow_phase[channel][count] - expected - expected_phase;
    error = ((error % (64'd1 << 24)) + (64'd1 << 24) + (64'd1 << 23)) % (64'd1 << 24) - (64'd1 << 23);
    if (error < 0) error = -error;
    seed_count++;
    if (error > seed_worst) seed_worst = error;
    if (error > SeedTolerance) begin
      fail($sformatf("channel %0d seed phase %.3f degrees from the receiver's at symbol count %0d",
                     channel, real'(error) * 360.0 / 16777216.0, count));
    end
  endtask

  task automatic check_follow(int handle, int channel);
    int points;
    longint next_freq;
    int count;
    int last;
    longint expected;
    longint worst;
    longint final_error;
    longint seed;
    longint phase;
    int seeds;
    int reach;
    void'($fscanf(handle, "%d %d %d", points, next_freq, reach));
    worst = 0;
    last  = -1;
    seeds = 0;
    for (int point = 0; point < points; point++) begin
      void'($fscanf(handle, "%d %d %d %d", count, expected, seed, phase));
      if (count < 0 || count >= FollowRecords || !follow_seen[channel][count]) begin
        fail($sformatf("channel %0d no record with symbol count %0d", channel, count));
        continue;
      end
      check_seed(channel, count, seed, phase);
      if (seed >= 0) seeds++;
      if (distance(follow_total[channel][count], expected) > worst) begin
        worst = distance(follow_total[channel][count], expected);
      end
      if (distance(follow_total[channel][count], expected) > FollowModelTolerance) begin
        fail($sformatf("channel %0d follow frequency %0d at symbol count %0d, receiver %0d",
                       channel, follow_total[channel][count], count, expected));
      end
      last = count;
    end
    if (last < 0) begin
      fail($sformatf("channel %0d no follow points", channel));
      return;
    end

    // No seed off the receiver's
    for (int other = 0; other < FollowRecords; other++) begin
      if (follow_seen[channel][other] && follow_seeded[channel][other]) seeds--;
    end
    if (seeds < 0) fail($sformatf("channel %0d %0d seeds the receiver does not take", channel, -seeds));
    final_error = follow_total[channel][last] - next_freq;
    $display("channel %0d: tracked carrier %.3f bins from the next, %0d points, worst %.4f bins from the receiver, %.4f bins off the next carrier at symbol count %0d",
             channel, real'(cfg[channel].freq - next_freq) * 128.0 / 16777216.0, points,
             real'(worst) * 128.0 / 16777216.0, real'(final_error) * 128.0 / 16777216.0, last);
    if (distance(follow_total[channel][last], next_freq) > FollowTolerance)
      fail($sformatf("channel %0d did not follow the next carrier", channel));
    if (reach >= 0 && (!follow_seen[channel][reach] ||
                       distance(follow_total[channel][reach], next_freq) > FollowTolerance))
      fail($sformatf("channel %0d not on the next carrier at symbol count %0d", channel, reach));
  endtask

  // Late detection: the hold is checked only where block B lies wholly on the preamble. Every
  // channel must reach the UW with a frequency within the report's tolerance and a phase the UW
  // correlation resolves.
  task automatic check_late(int channel);
    longint block_end;
    longint residual;
    real degrees;
    block_end = (cfg[channel].track_start - cfg[channel].base_offset + 4 * LoadSymbol) * SampleUnit;
    if (result[channel].uw_error_count == 0) begin
      fail($sformatf("channel %0d tracked no UW symbol", channel));
      return;
    end
    residual = ((uw_mean_error(channel) % (64'd1 << 22)) + (64'd1 << 22) + (64'd1 << 21)) %
        (64'd1 << 22) - (64'd1 << 21);
    degrees = real'(residual) * 360.0 / 16777216.0;
    $display("channel %0d: detection at preamble symbol %0d, hold frequency error %.2e, UW end at tracked symbol %0d, frequency error %.2e cycle/symbol, phase over the UW %.1f degrees from a rotation, at its end %.1f degrees",
             channel, (cfg[channel].detect - cfg[channel].base_offset) / 4 - (cfg[channel].t0 / SampleUnit) / 4,
             real'(result[channel].hold_freq_error) / 16777216.0,
             result[channel].uw_symbol_count, real'(result[channel].uw_freq_error) / 16777216.0, degrees,
             real'(result[channel].uw_phase_error) * 360.0 / 16777216.0);
    if (result[channel].seen_hold && result[channel].seen_count <= LoadSymbol - 1) begin
      $display("channel %0d: held from tracked symbol %0d, phase walk %.1f degrees to the UW end",
               channel, result[channel].seen_count,
               real'(wrap_cycle(result[channel].uw_phase_error - result[channel].seen_phase)) *
               360.0 / 16777216.0);
    end
    $display("channel %0d: after the preset %.1f degrees %.2e cycle/symbol, after the entry gear %.1f degrees %.2e, after the recover gear %.1f degrees %.2e",
             channel, real'(result[channel].gear_phase[0]) * 360.0 / 16777216.0,
             real'(result[channel].gear_freq[0]) / 16777216.0,
             real'(result[channel].gear_phase[1]) * 360.0 / 16777216.0,
             real'(result[channel].gear_freq[1]) / 16777216.0,
             real'(result[channel].gear_phase[2]) * 360.0 / 16777216.0,
             real'(result[channel].gear_freq[2]) / 16777216.0);
    if (!result[channel].uw_reached) begin
      fail($sformatf("channel %0d never reached the UW", channel));
      return;
    end
    if (block_end <= cfg[channel].t0 + 4 * SampleUnit * PreambleSymbols && result[channel].hold_seen)
      check_hold(channel);
    if (result[channel].uw_freq_error > ReportFreqLimit || result[channel].uw_freq_error < -ReportFreqLimit)
      fail($sformatf("channel %0d frequency at the UW", channel));
    if (degrees > UwPhaseLimit || degrees < -UwPhaseLimit)
      fail($sformatf("channel %0d phase at the UW", channel));
  endtask

  task automatic check_channel(int channel);
    real rms;
    rms = (result[channel].timing_count > 0) ?
        $sqrt(result[channel].timing_square / result[channel].timing_count) : 0.0;
    $display(
        "channel %0d: errors %0d/%0d (ideal %0d, limit %0d) timing rms %.3f mean %.3f freq error %0d esn0 %0d/4 dB (true %0d/4) soft mean %.2f drop %0d",
        channel, result[channel].errors, result[channel].bits, cfg[channel].ideal_errors,
        cfg[channel].max_errors, rms,
        (result[channel].timing_count > 0) ? result[channel].timing_sum / result[channel].timing_count : 0.0,
        result[channel].freq_error, result[channel].esn0, cfg[channel].esn0,
        (result[channel].soft_count > 0) ? real'(result[channel].soft_sum) / result[channel].soft_count : 0.0,
        result[channel].drop_symbol);
    if (!result[channel].finished) begin
      fail($sformatf("channel %0d did not finish", channel));
      return;
    end
    if (cfg[channel].run_end >= 0) begin
      $display("channel %0d: timing error %.3f sample at the end of the run, symbol %0d", channel,
               result[channel].run_timing, cfg[channel].run_end - 1);
    end
    if (cfg[channel].flush >= 0) return;
    // Decision errors of a burst with a constant run are only printed, because the carrier loop
    // coasts there through the entry and recover gears, whose detector needs transitions
    if (cfg[channel].run_end < 0 && result[channel].errors > cfg[channel].max_errors)
      fail($sformatf("channel %0d decision errors", channel));
    if (result[channel].false_drops > 0)
      fail($sformatf(
           "channel %0d lost lock %0d times on signal", channel, result[channel].false_drops));
    if (rms > TimingRmsLimit) fail($sformatf("channel %0d timing rms %.3f", channel, rms));
    if (cfg[channel].drop >= 0) begin
      if (result[channel].drop_symbol == 0 || result[channel].drop_symbol > cfg[channel].drop + DropDeadline) begin
        fail($sformatf("channel %0d lock not dropped in time", channel));
      end
      return;
    end
    if (late_set) check_late(channel);
    else check_hold(channel);
    if (cfg[channel].kick != 0 || (late_set && result[channel].uw_symbol_count < LoadSymbol)) begin
      real pull;
      pull = (result[channel].pull_count > 0) ? result[channel].pull_sum / result[channel].pull_count : 360.0;
      $display("channel %0d: kick %.1f degrees, mean phase error %.1f degrees over data symbols %0d to %0d",
               channel, real'(cfg[channel].kick) * 360.0 / 16777216.0, pull, PullStart, PullEnd - 1);
      if (pull > PullLimit) fail($sformatf("channel %0d no pull-in from the kick", channel));
    end
    if (result[channel].freq_error > FreqTolerance || result[channel].freq_error < -FreqTolerance) begin
      fail($sformatf("channel %0d frequency off by %0d", channel, result[channel].freq_error));
    end
    // Over one to three symbols the plain estimate scatters widely, but at 6 dB and above the
    // rails' magnitudes keep it far above 0 dB
    if (result[channel].early_seen && (cfg[channel].esn0 < 0 || cfg[channel].esn0 >= 24) &&
        result[channel].early_esn0 < 0) begin
      fail($sformatf("channel %0d Es/N0 %0d/4 dB over the first symbols after the UW", channel,
                     result[channel].early_esn0));
    end
    if (!result[channel].esn0_seen) begin
      fail($sformatf("channel %0d no Es/N0", channel));
    end else if (!esn0_checked) begin
      return;
    end else if (cfg[channel].esn0 < 0 || cfg[channel].esn0 > 80) begin
      if (result[channel].esn0 < EsN0Floor)
        fail($sformatf("channel %0d Es/N0 %0d below 18 dB", channel, result[channel].esn0));
    end else if (result[channel].esn0 > cfg[channel].esn0 + EsN0Tolerance ||
                 result[channel].esn0 < cfg[channel].esn0 - EsN0Tolerance) begin
      fail($sformatf(
           "channel %0d Es/N0 %0d against %0d", channel, result[channel].esn0, cfg[channel].esn0));
    end
  endtask

endmodule
