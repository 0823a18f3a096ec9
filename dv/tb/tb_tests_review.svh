// Detection after hdr_fail and Es/N0 at the edge of the acquisition range

// Holds every report to the reference model, and keeps the outcome of the dumped bursts for the
// floating-point receiver
class tb_holdoff_scoreboard extends tb_scoreboard;

  tb_outcome_scoreboard outcomes;

  function new();
    super.new();
    outcomes = new();
  endfunction

  virtual function void check(tb_report r);
    super.check(r);
    outcomes.check(r);
  endfunction

endclass

class tb_review_holdoff;

  localparam int Pairs = 4;
  localparam int EdgeBins = 16;

  tb_env env;
  tb_tests_load load;
  int active;
  tb_burst sent[8][$];
  longint detections[8][$];
  bit watching;
  bit stopped;

  // Samples as sent, and the good bursts dumped for the floating-point receiver
  tb_holdoff_scoreboard board;
  int dump_file;
  int unsigned thresholds[8];
  int kept_symbols[int];
  longint search_start[int];
  bit [31:0] stream[8][$];
  longint stream_base[8];

  function new(tb_env env);
    this.env = env;
    load = new(env);
    board = new();
    env.scoreboard = board;
    env.monitor.scoreboard = board;
    dump_file = $fopen("per_bursts.txt", "w");
  endfunction

  // The good burst goes out with every sample from the point where its channel's search began,
  // so the floating-point receiver meets the failed burst first
  function void dump(int s, tb_burst b);
    string line;
    longint first = search_start[b.id];
    $fdisplay(dump_file, "burst %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.4f %0d %0d %0d %0d",
              b.id, b.channel, b.rate, b.rs_code, b.kprime, b.depth, b.noise_free, b.esn0_qdb, b.amplitude,
              thresholds[s], env.acq_bins[s], b.uw_select, b.freq_micro, b.timing_step, b.lead_symbols, first,
              b.toa_true, first, -1, first, env.max_depth);
    line = "";
    foreach (b.data[c]) foreach (b.data[c][j]) line = {line, $sformatf("%02h", b.data[c][j])};
    $fdisplay(dump_file, "%s", line);
    for (longint n = first; n < b.first_index + b.segment_samples; n++) begin
      $fwrite(dump_file, "%08h", stream[s][n-stream_base[s]]);
    end
    $fwrite(dump_file, "\n");
  endfunction

  // Nothing after a failed header is decoded, so a failed burst may be cut short there
  function void render(int s, tb_burst b);
    bit [31:0] segment[$];
    b.transmit();
    if (kept_symbols.exists(b.id)) begin
      while (b.sym_i.size() > kept_symbols[b.id]) begin
        void'(b.sym_i.pop_back());
        void'(b.sym_q.pop_back());
      end
    end
    env.dump_codewords(b);
    tb_channel::render(b, stream_base[s] + stream[s].size(), segment);
    foreach (segment[n]) stream[s].push_back(segment[n]);
    env.driver.watch[s].push_back(b);
  endfunction


  function tb_burst failed_burst(int channel, int level, bit quiet, int sign);
    tb_burst b = env.new_burst(channel);
    if (!b.randomize() with {
          rate == 0;
          rs_code == 0;
          depth == 1;
          kprime inside {[48 : 64]};
          noise_free == quiet;
          esn0_qdb == 40;
          amplitude inside {[level : level + level / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(channel);
    b.sym_rate = env.sym_rate[channel];
    b.uw_select = 2'(env.uw_select[channel]);
    b.freq_micro = sign * b.freq_limit_micro;
    b.header_fault = HeaderBadCrc;
    b.guard_symbols = 8;
    b.alternate_payload();
    return b;
  endfunction

  function tb_burst good_burst(int channel, int level, bit quiet, int sign);
    tb_burst b = load.draw(channel, level, 16, 1, 40, quiet);
    b.freq_micro = sign * b.freq_limit_micro;
    b.lead_symbols = 0;
    return b;
  endfunction

  // CH_DETECT of every channel, polled while the samples go out
  task watch();
    bit [31:0] count[8];
    bit [31:0] value;
    watching = 1;
    stopped = 0;
    fork
      begin
        while (watching) begin
          for (int s = 0; s < active; s++) begin
            env.regs.read_channel(s, tb_register_bfm::ChDetect, value);
            if (value != count[s]) detections[s].push_back(env.driver.accepted[s]);
            count[s] = value;
          end
        end
        stopped = 1;
      end
    join_none
  endtask

  // Detections of one pair after a failure of unknown length. The failed burst is detected once in
  // its preamble. Its links then fail their peak tests until one finds the good burst, at the
  // latest LateLimit symbols into its preamble. The first link inside the preamble passes because
  // its FFT window holds preamble alone, so nothing else is detected from there to the good
  // burst's end. A detection is stamped with the accepted count when CH_DETECT was seen to move,
  // so the bounds allow ReadSlack samples.
  localparam int LateLimit = 119;
  localparam int ReadSlack = 64;

  function string check_chain(int channel, longint start, tb_burst failed, tb_burst good, output longint good_point,
                              output int links);
    return chain_verdict(detections[channel], start, failed, good, good_point, links);
  endfunction

  // Static, so that tests outside this class can hold their own detections to the same rule
  static function string chain_verdict(longint points[$], longint start, tb_burst failed, tb_burst good,
                                       output longint good_point, output int links);
    longint failed_end = failed.preamble_start() + 4 * PreambleSymbols + 16;
    longint good_late = good.preamble_start() + 4 * LateLimit + ReadSlack;
    longint point;
    int early = 0;
    int extra = 0;
    bit in_preamble = 0;
    string verdict = "";
    good_point = -1;
    links = 0;
    foreach (points[n]) begin
      point = points[n];
      if (point < start || point > good.last_sample_index) continue;
      if (point <= failed_end) begin
        early++;
      end else if (point > good_late || in_preamble) begin
        extra++;
      end else begin
        if (good_point >= 0) links++;
        good_point = point;
        in_preamble = point >= good.preamble_start() + ReadSlack;
      end
    end
    if (early != 1) verdict = {verdict, $sformatf(", %0d detections up to the failed preamble's end", early)};
    if (good_point < 0) begin
      verdict = {verdict, $sformatf(", no detection from the failed preamble's end to %0d symbols into the good preamble",
                                    LateLimit)};
    end
    if (extra != 0) verdict = {verdict, $sformatf(", %0d detections after the good burst's own", extra)};
    return verdict;
  endfunction

  // Preamble symbols in the FFT window of a detection, 0 to 128
  function int preamble_held(longint point, tb_burst good);
    longint held = (point + 544 - good.preamble_start()) / 4;
    if (held < 0) return 0;
    return held > 128 ? 128 : int'(held);
  endfunction

  // Each hdr_fail burst is detected once in its preamble and each good burst once by the chain
  function void check_detections(int channel);
    string line = "";
    string verdict;
    longint start = 0;
    longint good_point;
    int links;
    foreach (detections[channel][k]) line = {line, $sformatf(" %0d", detections[channel][k])};
    tb_log::note($sformatf("ch %0d: detections after samples%s", channel, line));
    for (int j = 0; j + 1 < sent[channel].size(); j += 2) begin
      verdict = check_chain(channel, start, sent[channel][j], sent[channel][j+1], good_point, links);
      tb_log::note($sformatf("ch %0d pair %0d: %0d failed links, good burst detected %0d samples from its preamble",
                             channel, j / 2, links, good_point - sent[channel][j+1].preamble_start()));
      if (verdict != "") begin
        tb_log::error($sformatf("ch %0d pair %0d%s", channel, j / 2, verdict), $sformatf("chain ch %0d pair %0d", channel, j / 2));
      end
      start = sent[channel][j+1].last_sample_index + 1;
    end
  endfunction

  // Detections after the channel's last burst, whose FFT window the last samples never fill, so
  // they count in CH_DETECT and never reach the peak test
  function int trailing(int channel, longint last);
    trailing = 0;
    foreach (detections[channel][n]) if (detections[channel][n] > last) trailing++;
  endfunction

  // Every detection that does not start a burst is a failed peak test
  task check_counters(int channel);
    bit [31:0] value;
    bit [31:0] detects;
    env.regs.read_channel(channel, tb_register_bfm::ChOk, value);
    if (value != Pairs) tb_log::error($sformatf("ch %0d: CH_OK %0d, expected %0d", channel, value, Pairs));
    env.regs.read_channel(channel, tb_register_bfm::ChHdrFail, value);
    if (value != Pairs) tb_log::error($sformatf("ch %0d: CH_HDR_FAIL %0d, expected %0d", channel, value, Pairs));
    env.regs.read_channel(channel, tb_register_bfm::ChUwMiss, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_UW_MISS %0d", channel, value));
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, detects);
    env.regs.read_channel(channel, tb_register_bfm::ChPeakFail, value);
    if (detects - value != 2 * Pairs + trailing(channel, sent[channel][$].last_sample_index)) begin
      tb_log::error($sformatf("ch %0d: CH_DETECT %0d less CH_PEAK_FAIL %0d, expected %0d", channel, detects, value,
                              2 * Pairs + trailing(channel, sent[channel][$].last_sample_index)));
    end
  endtask

  // A hdr_fail burst with an alternating payload, then a good burst after 8 guard symbols, both
  // at +0.125 or -0.125 of the symbol rate. Even channels start noise-free, odd ones at 10 dB,
  // and the noise alternates pair by pair. The alternating rails put the payload's power far
  // outside the acquisition range, so every link on it fails.
  task holdoff_edge();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int level;
    int sign;
    bit quiet;
    real noise;
    real preamble;
    real sigma;
    int unsigned threshold;
    tb_burst b;

    active = env.channels < 8 ? env.channels : 8;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), EdgeBins);
      level = $urandom_range(850, 200);
      for (int k = 0; k < Pairs; k++) begin
        quiet = (s + k) % 2 == 0;
        sign = (k / 2 + s) % 2 == 0 ? 1 : -1;
        sent[s].push_back(failed_burst(s, level, quiet, sign));
        sent[s].push_back(good_burst(s, level, quiet, sign));
      end

      // Midway between the noise and the weakest preamble, N + P/2 with N and P at 10 dB
      noise = 0.0;
      preamble = 1e12;
      foreach (sent[s][k]) begin
        b = sent[s][k];
        sigma = b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
        if (2.0 * sigma ** 2 > noise) noise = 2.0 * sigma ** 2;
        if (2.0 * b.amplitude ** 2 < preamble) preamble = 2.0 * b.amplitude ** 2;
      end
      threshold = int'(noise + preamble / 2.0);
      if (threshold <= 2.0 * noise) tb_log::error($sformatf("ch %0d: threshold %0d not above 2N", s, threshold));
      tb_log::note($sformatf("ch %0d: amplitude %0d, noise power %0.0f, threshold %0d", s, level, noise, threshold));
      thresholds[s] = threshold;
      load.setup(s, threshold);
    end

    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    for (int s = 0; s < active; s++) begin
      stream_base[s] = env.driver.queued[s];
      foreach (sent[s][k]) begin
        b = sent[s][k];
        if (k % 2 == 1) search_start[b.id] = k == 1 ? stream_base[s] : sent[s][k-2].last_sample_index + 1;
        render(s, b);
        env.scoreboard.expect_report(tb_model::predict(b));
        if (k % 2 == 1) begin
          board.outcomes.expect_burst(b);
          dump(s, b);
        end
      end
      env.driver.push(s, stream[s]);
      load.post_noise(s, 192, load.sigma_of(sent[s][$]), $urandom);
    end
    watch();
    env.wait_done();
    watching = 0;
    wait (stopped);
    board.outcomes.close();
    $fclose(dump_file);

    for (int s = 0; s < active; s++) begin
      check_detections(s);
      check_counters(s);
    end
  endtask

endclass

// The shortest legal bursts in windows that open 100 symbols into the preamble
class tb_review_late extends tb_late_tests;

  localparam int PerLevel = 2;
  localparam int LateOffset = 100;

  int review_levels[3] = '{40, 56, 80};

  function new(tb_env env);
    super.new(env);
  endfunction

  // Rate 7/8, I = 1, k' = 1 and t = 8
  function tb_burst draw(int slot, int level_qdb);
    tb_burst b = env.new_burst(channel_of[slot]);
    if (!b.randomize() with {
          rate == 4;
          rs_code == 1;
          depth == 1;
          kprime == 1;
          noise_free == 0;
          amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.esn0_qdb = level_qdb;
    return b;
  endfunction

  function void plan();
    int rates[4] = '{64000, 512000, 128000, 256000};
    tb_burst b;
    for (int s = 0; s < active; s++) begin
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], rates[s%4], $urandom_range(3, 0), 16);
      amplitude_low[s] = $urandom_range(850, 160);
    end
    for (int k = 0; k < PerLevel; k++) begin
      foreach (review_levels[l]) begin
        for (int s = 0; s < active; s++) begin
          b = draw(s, review_levels[l]);
          b.freq_micro = (s + k) % 2 == 0 ? b.freq_limit_micro : -b.freq_limit_micro;
          quarter_of[b.id] = (s + k + l) % 4;
          offset_of[b.id] = LateOffset;
          slot_of[b.id] = s;
          env.plan_burst(b, channel_of[s]);
          bursts[s].push_back(b);
        end
      end
    end
  endfunction

  // Reported Es/N0 per level, read from the reports matched to their bursts by TOA
  function void summarize_esn0();
    real sum[int];
    int count[int];
    int failed[int];
    tb_burst b;
    foreach (review_levels[l]) begin
      sum[review_levels[l]] = 0.0;
      count[review_levels[l]] = 0;
      failed[review_levels[l]] = 0;
    end
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        if (outcomes.outcome_of[b.id] != OutcomeOk) failed[b.esn0_qdb]++;
        foreach (outcomes.history[n]) begin
          if (outcomes.history[n].channel() != b.channel) continue;
          if (real'(outcomes.history[n].toa()) - b.toa_true > tb_outcome_scoreboard::ToaWindow) continue;
          if (real'(outcomes.history[n].toa()) - b.toa_true < -tb_outcome_scoreboard::ToaWindow) continue;
          sum[b.esn0_qdb] += outcomes.history[n].esn0_qdb() / 4.0;
          count[b.esn0_qdb]++;
          break;
        end
      end
    end
    foreach (review_levels[l]) begin
      $display("LATE ESN0 %0.2f dB: %0d bursts not ok, %0d reports, mean reported Es/N0 %0.2f dB",
               review_levels[l] / 4.0, failed[review_levels[l]], count[review_levels[l]],
               count[review_levels[l]] == 0 ? 0.0 : sum[review_levels[l]] / count[review_levels[l]]);
      env.require(failed[review_levels[l]] == 0, $sformatf("bursts lost at %0.2f dB", review_levels[l] / 4.0));
    end
    outcomes.payload_checked = outcomes.strict.payload_checked;
    outcomes.latency_checked = outcomes.strict.latency_checked;
    outcomes.worst_latency = outcomes.strict.worst_latency;
  endfunction

  task late_esn0();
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
    summarize_esn0();
    env.require(outcomes.bursts == $size(review_levels) * PerLevel * active, "burst count");
  endtask

endclass

class tb_review_tests;

  static task start(tb_env env, string name);
    tb_review_holdoff holdoff;
    tb_review_late late;
    case (name)
      "holdoff_edge": begin
        holdoff = new(env);
        holdoff.holdoff_edge();
      end
      default: begin
        late = new(env);
        late.late_esn0();
      end
    endcase
  endtask

endclass
