// Scheduled windows that open late in the preamble

// Keeps the outcome of every burst for the floating-point receiver and holds the clean and
// 10 dB bursts to the full report checks as well.
class tb_late_scoreboard extends tb_outcome_scoreboard;

  tb_scoreboard strict;
  tb_expect expect_of[int];
  outcome_e outcome_of[int];
  bit header_of[int];
  bit check_rotation;

  function new();
    super.new();
    strict = new();
  endfunction

  function void expect_late(tb_burst b);
    expect_of[b.id] = tb_model::predict(b);
    if (check_rotation) expect_of[b.id].rotation = b.uw_rotation;
    expect_burst(b);
  endfunction

  function bit strict_burst(tb_burst b);
    return b.noise_free || int'(b.esn0_qdb) >= strict_level;
  endfunction

  function void settle(tb_burst b, outcome_e outcome, real toa_error, bit header);
    outcome_of[b.id] = outcome;
    header_of[b.id] = header;
    record(b, outcome, toa_error, header);
  endfunction

  virtual function void check(tb_report r);
    int channel = r.channel();
    real error;
    tb_burst b;
    history.push_back(r);
    compared++;
    expected_total++;
    measurement_checked++;
    rotations_seen[r.rotation()]++;
    while (waiting[channel].size() != 0) begin
      b = waiting[channel][0];
      error = real'(r.toa()) - b.toa_true;
      if (error < -ToaWindow) break;
      void'(waiting[channel].pop_front());
      if (error > ToaWindow) begin
        settle(b, OutcomeNoReport, 0.0, 0);
        continue;
      end
      settle(b, judge(b, r), error, header_kept(b, r));
      expect_of[b.id].received = r;
      if (strict_burst(b)) begin
        strict.expect_report(expect_of[b.id]);
        strict.check(r);
      end
      return;
    end
    spurious++;
    tb_log::note($sformatf("report matches no burst: %s", r.describe()));
  endfunction

  function int waiting_total();
    waiting_total = 0;
    for (int c = 0; c < 32; c++) waiting_total += waiting[c].size();
  endfunction

  function void close_late();
    for (int c = 0; c < 32; c++) begin
      while (waiting[c].size() != 0) settle(waiting[c].pop_front(), OutcomeNoReport, 0.0, 0);
    end
    $fclose(result_file);
  endfunction

endclass

class tb_late_tests;

  localparam int FrequencyPoints = 4;
  localparam int WindowSymbols = 32;
  localparam int ArmMargin = 320;

  // Detection points in symbols after the preamble start, and Es/N0 in 0.25 dB (-1 noise-free).
  // 6 dB comes twice because the block is held to the model there by counts alone.
  int offsets[7] = '{0, 24, 32, 60, 80, 100, 119};
  int levels[4] = '{-1, 40, 24, 24};

  tb_env env;
  tb_late_scoreboard outcomes;
  int dump_file;
  int active;
  int channel_of[8];
  int amplitude_low[8];
  int unsigned thresholds[8];
  tb_burst bursts[8][$];
  longint window_open[int];
  longint search_start[int];
  int offset_of[int];
  int slot_of[int];
  int quarter_of[int];

  function new(tb_env env);
    this.env = env;
    outcomes = new();
    outcomes.strict_level = 40;
    env.scoreboard = outcomes;
    env.monitor.scoreboard = outcomes;
    dump_file = $fopen("per_bursts.txt", "w");
  endfunction

  static task start(tb_env env);
    tb_late_tests test = new(env);
    test.late_window();
  endtask

  function tb_burst draw(int slot, int level_qdb);
    tb_burst b = env.new_burst(channel_of[slot]);
    int top_rate = level_qdb >= 0 && level_qdb < 40 ? 2 : 4;
    if (!b.randomize() with {
          rate <= top_rate;
          rs_code == 0;
          depth == 1;
          kprime inside {[8 : 24]};
          noise_free == (level_qdb < 0);
          amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    if (level_qdb >= 0) b.esn0_qdb = level_qdb;
    return b;
  endfunction

  // Fields that a test adds to the end of a burst's line
  virtual function string dump_extra(tb_burst b);
    return "";
  endfunction

  virtual function void dump(tb_burst b, const ref bit [31:0] words[$]);
    string line;
    $fdisplay(dump_file, "burst %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.4f %0d %0d %0d%s",
              b.id, b.channel, b.rate, b.rs_code, b.kprime, b.depth, b.noise_free, b.esn0_qdb, b.amplitude,
              thresholds[slot_of[b.id]], env.acq_bins[b.channel], b.uw_select, b.freq_micro, b.timing_step,
              b.lead_symbols, b.first_index, b.toa_true, window_open[b.id],
              window_open[b.id] + 4 * WindowSymbols, search_start[b.id], dump_extra(b));
    line = "";
    foreach (b.data[c]) foreach (b.data[c][j]) line = {line, $sformatf("%02h", b.data[c][j])};
    $fdisplay(dump_file, "%s", line);
    line = "";
    foreach (words[n]) line = {line, $sformatf("%08h", words[n])};
    $fdisplay(dump_file, "%s", line);
  endfunction

  task arm(tb_burst b);
    env.regs.sw_window(b.channel, window_open[b.id], WindowSymbols);
  endtask

  // Every window offset against every frequency point at each level, with the timing quarter
  // turning over both
  function void plan();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int points = $size(offsets) * FrequencyPoints;
    int slot = 0;
    tb_burst b;
    foreach (channel_of[s]) begin
      channel_of[s] = s * env.channels / $size(channel_of);
      env.set_channel(channel_of[s], rates[s%4], $urandom_range(3, 0), 16);
      amplitude_low[s] = $urandom_range(850, 160);
    end
    foreach (levels[l]) begin
      for (int k = 0; k < points; k++) begin
        b = draw(slot, levels[l]);
        case (k % FrequencyPoints)
          0: b.freq_micro = b.freq_limit_micro;
          1: b.freq_micro = -b.freq_limit_micro;
          2: b.freq_micro = 0;
          default: ;
        endcase
        quarter_of[b.id] = (k % FrequencyPoints + k / FrequencyPoints + l) % 4;
        offset_of[b.id] = offsets[k/FrequencyPoints];
        slot_of[b.id] = slot;
        env.plan_burst(b, channel_of[slot]);
        bursts[slot].push_back(b);
        slot = (slot + 1) % active;
      end
    end
  endfunction

  // The window opens on the last group boundary at or before the burst's offset into the
  // preamble, so D never lies later than that offset. Before the UW the receiver samples at
  // D + 546 + 4n, and the timing offset puts those instants in the burst's quarter of the symbol.
  // Quarter 0 is centred on the half-symbol point, where the UW chips are read at their crossings.
  virtual function void place(tb_burst b, longint first_index, longint resume);
    longint target = first_index + 4 * b.lead_symbols + 4 * offset_of[b.id];
    longint open_at = target - ((target - resume) % 4 + 4) % 4;
    real instant = 1.5 + quarter_of[b.id] + $urandom_range(1023, 0) / 1024.0;
    real offset = real'(open_at + 546 - first_index - 4 * b.lead_symbols) - instant;
    offset -= 4.0 * $floor(offset / 4.0);
    window_open[b.id] = open_at;
    b.timing_step = int'($floor(offset * 1024.0));
    if (b.timing_step > 4095) b.timing_step = 4095;
  endfunction

  // After a normal end the groups of four restart at the sample after the burst
  virtual function longint search_resume(tb_burst b, longint resume);
    return b.last_sample_index + 1;
  endfunction

  // Renders every burst, then arms each channel's first two windows before any sample goes out
  task send_all();
    bit [31:0] words[8][$];
    bit [31:0] segment[$];
    longint next_index;
    longint resume;
    real sigma;
    for (int s = 0; s < active; s++) begin
      next_index = env.driver.queued[channel_of[s]];
      resume = next_index;
      sigma = 0.0;
      foreach (bursts[s][k]) begin
        segment.delete();
        place(bursts[s][k], next_index, resume);
        bursts[s][k].transmit();
        env.dump_codewords(bursts[s][k]);
        tb_channel::render(bursts[s][k], next_index, segment);
        search_start[bursts[s][k].id] = resume;
        resume = search_resume(bursts[s][k], resume);
        next_index += segment.size();
        foreach (segment[n]) words[s].push_back(segment[n]);
        env.driver.watch[channel_of[s]].push_back(bursts[s][k]);
        outcomes.expect_late(bursts[s][k]);
        dump(bursts[s][k], segment);
        sigma = bursts[s][k].noise_free ? 0.0 : bursts[s][k].amplitude / $sqrt(10.0 ** (bursts[s][k].esn0_db() / 10.0));
      end
      tb_channel::render_gap(4 * 48, sigma, {$urandom, $urandom}, words[s]);
      env.plan[channel_of[s]].delete();
    end
    for (int s = 0; s < active; s++) begin
      for (int k = 0; k < 2 && k < bursts[s].size(); k++) arm(bursts[s][k]);
    end
    for (int s = 0; s < active; s++) env.driver.push(channel_of[s], words[s]);
  endtask

  // A window is queued once the burst two before it has ended, so that one set is free
  task arm_rest();
    int next[8];
    bit pending = 1;
    foreach (next[s]) next[s] = 2;
    while (pending) begin
      pending = 0;
      for (int s = 0; s < active; s++) begin
        if (next[s] >= bursts[s].size()) continue;
        pending = 1;
        if (env.driver.accepted[channel_of[s]] >= bursts[s][next[s]-2].last_sample_index + ArmMargin) begin
          arm(bursts[s][next[s]]);
          next[s]++;
        end
      end
      #(10 * 500);
    end
  endtask

  task drain();
    longint deadline;
    while (!env.driver.idle()) #(10 * 1000);
    deadline = tb_log::cycle() + 100000;
    while (outcomes.waiting_total() != 0 && tb_log::cycle() < deadline) #(10 * 1000);
    #(10 * 3000);
    outcomes.close_late();
    $fclose(dump_file);
  endtask

  // One line per burst that did not end as the test wanted, with its stimulus
  task print_cases();
    outcome_e outcome;
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        outcome = outcomes.outcome_of[bursts[s][k].id];
        if (outcome == outcomes.wanted_outcome) continue;
        $display("LATE CASE burst %0d ch %0d window %0d symbols (open at %0d) f %0d ppm timing %0d/1024 quarter %0d %s rate %0d: %s",
                 bursts[s][k].id, bursts[s][k].channel, offset_of[bursts[s][k].id], window_open[bursts[s][k].id],
                 bursts[s][k].freq_micro, bursts[s][k].timing_step, quarter_of[bursts[s][k].id],
                 bursts[s][k].noise_free ? "noise-free" : $sformatf("%0.2f dB", bursts[s][k].esn0_db()),
                 bursts[s][k].rate, outcome.name());
      end
    end
  endtask

  // Every window was used, so none may have been discarded
  task check_discards();
    bit [31:0] value;
    for (int s = 0; s < active; s++) begin
      env.regs.read_channel(channel_of[s], tb_register_bfm::ChWinDiscard, value);
      if (value != 0) tb_log::error($sformatf("ch %0d: CH_WIN_DISCARD %0d", channel_of[s], value));
    end
  endtask

  task summarize();
    int failed;
    int total;
    foreach (levels[l]) begin
      if (l > 0 && levels[l] == levels[l-1]) continue;
      foreach (offsets[o]) begin
        failed = 0;
        total = 0;
        for (int s = 0; s < active; s++) begin
          foreach (bursts[s][k]) begin
            if (offset_of[bursts[s][k].id] != offsets[o]) continue;
            if (!(levels[l] < 0 ? bursts[s][k].noise_free : !bursts[s][k].noise_free && bursts[s][k].esn0_qdb == levels[l])) continue;
            total++;
            if (outcomes.outcome_of[bursts[s][k].id] != OutcomeOk) failed++;
          end
        end
        $display("LATE %s, window %0d symbols into the preamble: %0d of %0d bursts failed",
                 levels[l] < 0 ? "noise-free" : $sformatf("%0.2f dB", levels[l] / 4.0), offsets[o], failed, total);
      end
    end

    print_cases();
    check_discards();
    $display("TOA 10.00 dB: %0d bursts, RMS %0.3f (1/64 symbol)", outcomes.strict.toa_error_count[40],
             outcomes.strict.toa_rms(40));
    outcomes.payload_checked = outcomes.strict.payload_checked;
    outcomes.latency_checked = outcomes.strict.latency_checked;
    outcomes.worst_latency = outcomes.strict.worst_latency;
  endtask

  task late_window();
    active = env.channels < 8 ? env.channels : 8;
    plan();
    for (int s = 0; s < active; s++) begin
      thresholds[s] = env.threshold(channel_of[s]);
      env.regs.sw_threshold(channel_of[s], thresholds[s]);
      env.regs.sw_chan_cfg(channel_of[s], env.sym_rate[channel_of[s]], env.uw_select[channel_of[s]], 0.125);
    end
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    send_all();
    arm_rest();
    drain();
    summarize();
    env.require(outcomes.bursts == $size(levels) * $size(offsets) * FrequencyPoints, "burst count");
  endtask

endclass

// Late and on-time windows at 4 dB, held to the same header losses
class tb_late_low extends tb_late_tests;

  localparam int LevelQdb = 16;
  localparam int LastOnTime = 24;
  localparam real Z = 1.959964;

  // Four on-time and four late offsets, the last three late ones at the edges of the range
  // where the first UW chips reach the tracked symbols
  int low_offsets[8] = '{0, 8, 16, 24, 32, 72, 105, 119};
  int rounds = 8;

  function new(tb_env env);
    super.new(env);
    outcomes.check_latency = 0;
  endfunction

  static task start(tb_env env);
    tb_late_low test = new(env);
    test.late_4db();
  endtask

  // Rate 1/2 with the shortest codeword, so the run is spent on headers
  function tb_burst draw(int slot, int level_qdb);
    tb_burst b = env.new_burst(channel_of[slot]);
    if (!b.randomize() with {
          rate == 0;
          rs_code == 1;
          depth == 1;
          kprime inside {[1 : 4]};
          noise_free == 0;
          lead_symbols == 16;
          amplitude == amplitude_low[slot];
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.esn0_qdb = level_qdb;
    return b;
  endfunction

  // Each round has every offset at both edges of the range, zero and a random offset
  function void plan();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int slot = 0;
    tb_burst b;
    for (int s = 0; s < active; s++) begin
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], rates[s%4], $urandom_range(3, 0), 16);
      amplitude_low[s] = $urandom_range(850, 160);
    end
    for (int round = 0; round < rounds; round++) begin
      foreach (low_offsets[o]) begin
        for (int point = 0; point < FrequencyPoints; point++) begin
          b = draw(slot, LevelQdb);
          case (point)
            0: b.freq_micro = b.freq_limit_micro;
            1: b.freq_micro = -b.freq_limit_micro;
            2: b.freq_micro = 0;
            default: ;
          endcase
          quarter_of[b.id] = (point + o + round) % 4;
          offset_of[b.id] = low_offsets[o];
          slot_of[b.id] = slot;
          env.plan_burst(b, channel_of[slot]);
          bursts[slot].push_back(b);
          slot = (slot + 1) % active;
        end
      end
    end
  endfunction

  static function void wilson(int count, int total, output real low, output real high);
    real p = real'(count) / total;
    real centre = (p + Z ** 2 / (2.0 * total)) / (1.0 + Z ** 2 / total);
    real half = Z * $sqrt(p * (1.0 - p) / total + Z ** 2 / (4.0 * total ** 2)) / (1.0 + Z ** 2 / total);
    low = centre - half;
    high = centre + half;
  endfunction

  static function string percent(real fraction);
    return $sformatf("%s%0.2f %%", fraction < 0.0 ? "-" : "+", 100.0 * (fraction < 0.0 ? -fraction : fraction));
  endfunction

  // Lost headers per offset, then late against on-time. The interval is Newcombe's for a
  // difference of two proportions, built from both Wilson intervals, and the late windows fail
  // only when it lies wholly above zero.
  task summarize_headers();
    int lost[int];
    int failed[int];
    int total[int];
    int late_lost = 0;
    int late_total = 0;
    int early_lost = 0;
    int early_total = 0;
    real late_low, late_high, early_low, early_high;
    real late_rate, early_rate;
    real low, high;
    tb_burst b;

    foreach (low_offsets[o]) begin
      lost[low_offsets[o]] = 0;
      failed[low_offsets[o]] = 0;
      total[low_offsets[o]] = 0;
    end
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        total[offset_of[b.id]]++;
        if (outcomes.outcome_of[b.id] != OutcomeOk) failed[offset_of[b.id]]++;
        if (!outcomes.header_of[b.id]) lost[offset_of[b.id]]++;
      end
    end
    foreach (low_offsets[o]) begin
      $display("LATE 4.00 dB, window %0d symbols into the preamble: %0d of %0d headers lost, %0d bursts not ok",
               low_offsets[o], lost[low_offsets[o]], total[low_offsets[o]], failed[low_offsets[o]]);
      if (low_offsets[o] > LastOnTime) begin
        late_lost += lost[low_offsets[o]];
        late_total += total[low_offsets[o]];
      end else begin
        early_lost += lost[low_offsets[o]];
        early_total += total[low_offsets[o]];
      end
    end

    print_cases();
    check_discards();

    wilson(late_lost, late_total, late_low, late_high);
    wilson(early_lost, early_total, early_low, early_high);
    late_rate = real'(late_lost) / late_total;
    early_rate = real'(early_lost) / early_total;
    low = late_rate - early_rate - $sqrt((late_rate - late_low) ** 2 + (early_high - early_rate) ** 2);
    high = late_rate - early_rate + $sqrt((late_high - late_rate) ** 2 + (early_rate - early_low) ** 2);
    $display("LATE HEADERS 4.00 dB: late windows lost %0d of %0d, on-time windows %0d of %0d, difference %s, 95 %% interval %s to %s",
             late_lost, late_total, early_lost, early_total, percent(late_rate - early_rate), percent(low), percent(high));
    env.require(low <= 0.0, "late windows lose more headers than on-time windows");
  endtask

  // At 4 dB the preamble gives S = P + N = 3.5 N, so the usual midway threshold would fall near
  // the 2 N firmware floor. We keep one amplitude per channel and set 2.25 N instead. At 2.5 N
  // about 3 % of the windows opening at the preamble start closed before the long average got there.
  function int unsigned low_threshold(int slot);
    real noise = 2.0 * amplitude_low[slot] ** 2 / 10.0 ** (LevelQdb / 40.0);
    return int'(2.25 * noise);
  endfunction

  task late_4db();
    void'($value$plusargs("rounds=%d", rounds));
    active = env.channels < 8 ? env.channels : 8;
    plan();
    for (int s = 0; s < active; s++) begin
      thresholds[s] = low_threshold(s);
      env.regs.sw_threshold(channel_of[s], thresholds[s]);
      env.regs.sw_chan_cfg(channel_of[s], env.sym_rate[channel_of[s]], env.uw_select[channel_of[s]], 0.125);
    end
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    send_all();
    arm_rest();
    drain();
    summarize_headers();
    env.require(outcomes.bursts == rounds * $size(low_offsets) * FrequencyPoints, "burst count");
  endtask

endclass
