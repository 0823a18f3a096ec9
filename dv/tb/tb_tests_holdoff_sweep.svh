// Good bursts at the minimum guard after failed ones, over offset, Es/N0, payload and threshold

typedef enum int {
  FailHeader,
  FailUwMiss,
  FailCarrierDrop
} failure_e;

// Zero and one are the lowest values CH_THRESHOLD takes, N is the noise power
typedef enum int {
  ThresholdZero,
  ThresholdOne,
  ThresholdTwoN,
  ThresholdThreeN,
  ThresholdQuarterPreamble
} threshold_e;

// Guard after the failed burst: the minimum on every pair, 272 to 313 symbols on every pair, or
// on the odd pairs only
typedef enum int {
  GuardMinimum,
  GuardSilence,
  GuardAlternate
} spacing_e;

class tb_holdoff_sweep extends tb_review_holdoff;

  localparam int PairsPerChannel = 4;
  localparam int Combinations = 6;
  localparam int StrongGain = 10;
  localparam int StrongQdb = 80;
  localparam int StrongAmplitude = 100;
  localparam int SpacingPairs = 8;
  localparam int SpacingFirst = 272;
  localparam int SpacingLast = 313;

  // Per channel: the failure, Es/N0 in 0.25 dB (-1 noise-free), the threshold rule, and whether
  // the odd pairs carry a failed burst 20 dB above the good one
  failure_e failure_of[8];
  int level_of[8];
  threshold_e rule_of[8];
  bit strong_of[8];
  spacing_e spacing_of[8];

  string name;
  int pairs = PairsPerChannel;
  tb_burst failed[8][$];
  tb_burst good[8][$];
  tb_expect failed_expect[8][$];
  tb_expect good_expect[8][$];
  bit alternating_of[int];
  bit strong_pair[int];
  string verdict_of[int];
  int failed_pairs;

  function new(tb_env env, string name);
    super.new(env);
    this.name = name;
    choose();
  endfunction

  static task start(tb_env env, string name);
    tb_holdoff_sweep test = new(env, name);
    test.run();
  endtask

  // hdr_fail and UW miss at 6 dB have a test of their own, so that a loss there does not hide the
  // results at 10 dB and noise-free
  function void choose();
    case (name)
      "holdoff_truncated": begin
        level_of = '{-1, -1, 40, 40, 24, 24, 40, 24};
        rule_of = '{ThresholdZero, ThresholdOne, ThresholdTwoN, ThresholdThreeN, ThresholdTwoN, ThresholdThreeN,
                    ThresholdTwoN, ThresholdTwoN};
        strong_of = '{0, 1, 0, 1, 0, 1, 1, 1};
        foreach (failure_of[s]) failure_of[s] = FailCarrierDrop;
      end
      "holdoff_spacing": begin
        level_of = '{-1, -1, -1, -1, 40, 40, 24, 24};
        rule_of = '{ThresholdZero, ThresholdOne, ThresholdZero, ThresholdOne, ThresholdTwoN, ThresholdThreeN,
                    ThresholdThreeN, ThresholdTwoN};
        spacing_of = '{GuardSilence, GuardSilence, GuardSilence, GuardSilence, GuardAlternate, GuardAlternate,
                       GuardAlternate, GuardAlternate};
        foreach (failure_of[s]) failure_of[s] = s % 4 < 2 ? FailHeader : FailUwMiss;
        pairs = SpacingPairs;
        void'($value$plusargs("pairs=%d", pairs));
      end
      "holdoff_6db": begin
        level_of = '{24, 24, 24, 24, 24, 24, 24, 24};
        rule_of = '{ThresholdTwoN, ThresholdTwoN, ThresholdTwoN, ThresholdTwoN, ThresholdThreeN, ThresholdThreeN,
                    ThresholdThreeN, ThresholdThreeN};
        strong_of = '{0, 0, 1, 1, 0, 0, 1, 1};
        foreach (failure_of[s]) failure_of[s] = s % 2 == 0 ? FailHeader : FailUwMiss;
      end
      default: begin
        level_of = '{-1, -1, 40, 40, 40, 40, -1, -1};
        rule_of = '{ThresholdZero, ThresholdOne, ThresholdTwoN, ThresholdThreeN, ThresholdTwoN, ThresholdThreeN,
                    ThresholdOne, ThresholdZero};
        strong_of = '{0, 1, 0, 1, 1, 0, 0, 1};
        foreach (failure_of[s]) failure_of[s] = name == "holdoff_uw_miss" ? FailUwMiss : FailHeader;
      end
    endcase
  endfunction

  function int group_of(int s);
    group_of = 0;
    for (int c = 0; c < s; c++) if (level_of[c] == level_of[s]) group_of++;
  endfunction

  // Rate 1/2 with t = 8, so that an alternating payload keeps both rails alternating up to the
  // last 128 symbols of parity
  function tb_burst make_failed(int s, int amplitude, int sign, bit alternating, bit stronger);
    tb_burst b = env.new_burst(s);
    int symbols;
    if (!b.randomize() with {
          rate == 0;
          rs_code == 1;
          depth == 1;
          kprime inside {[32 : 48]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.noise_free = level_of[s] < 0;
    if (level_of[s] >= 0) b.esn0_qdb = level_of[s] + (stronger ? StrongQdb : 0);
    b.amplitude = (stronger ? StrongGain : 1) * (amplitude + $urandom_range(amplitude / 8, 0));
    b.freq_micro = sign * b.freq_limit_micro;
    b.guard_symbols = 8;
    if (alternating) b.alternate_payload(1);
    alternating_of[b.id] = alternating;
    strong_pair[b.id] = stronger;

    case (failure_of[s])
      FailHeader: b.header_fault = header_fault_e'($urandom_range(4, 1));
      FailUwMiss: b.uw_select = 2'(b.uw_select + $urandom_range(3, 1));
      default: begin
        symbols = 8 * (b.kprime + 2 * b.t()) + 6;
        b.carrier_drop_symbol = tb_tests_load::HeaderEndSymbols + $urandom_range(symbols - 64, 64);
      end
    endcase
    return b;
  endfunction

  // Rate 1/2 at 6 dB, where the reference model's error-free decoding holds
  function tb_burst make_good(int s, int amplitude, int sign);
    tb_burst b = env.new_burst(s);
    int top_rate = level_of[s] >= 0 && level_of[s] < 40 ? 0 : 4;
    if (!b.randomize() with {
          rate <= top_rate;
          kprime <= 16;
          depth == 1;
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.noise_free = level_of[s] < 0;
    if (level_of[s] >= 0) b.esn0_qdb = level_of[s];
    b.amplitude = amplitude + $urandom_range(amplitude / 8, 0);
    b.freq_micro = sign * b.freq_limit_micro;
    b.lead_symbols = 0;
    return b;
  endfunction

  // Pair k of a channel takes combination k + 4 g, with g counting the earlier channels at the
  // same Es/N0, so that every level meets every offset with both payloads
  virtual function void plan();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int signs[3] = '{0, 1, -1};
    int amplitude;
    int combination;
    bit stronger;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), EdgeBins);
      amplitude = strong_of[s] ? StrongAmplitude : $urandom_range(850, 160);
      for (int k = 0; k < pairs; k++) begin
        combination = (k + pairs * group_of(s)) % Combinations;
        stronger = strong_of[s] && k % 2 == 1;
        failed[s].push_back(make_failed(s, amplitude, signs[combination%3], combination >= 3, stronger));
        good[s].push_back(make_good(s, amplitude, signs[combination%3]));
        if (spacing_of[s] == GuardSilence || (spacing_of[s] == GuardAlternate && k % 2 == 1)) begin
          failed[s][k].guard_symbols = SpacingFirst + (SpacingLast - SpacingFirst) * k / (pairs > 1 ? pairs - 1 : 1);
        end
      end
    end
  endfunction

  virtual function int unsigned threshold_of(int s);
    real noise = 2.0 * load.sigma_of(good[s][0]) ** 2;
    case (rule_of[s])
      ThresholdZero: return 0;
      ThresholdOne: return 1;
      ThresholdTwoN: return int'($floor(2.0 * noise)) + 1;
      default: return int'($floor(3.0 * noise));
    endcase
  endfunction

  function void send_all();
    tb_expect e;
    bit [31:0] tail[$];
    for (int s = 0; s < active; s++) begin
      stream_base[s] = env.driver.queued[s];
      foreach (failed[s][k]) begin
        search_start[good[s][k].id] = k == 0 ? stream_base[s] : good[s][k-1].last_sample_index + 1;
        render(s, failed[s][k]);
        e = tb_model::predict(failed[s][k]);
        failed[s][k].in_window = failure_of[s] != FailUwMiss;
        if (failure_of[s] != FailUwMiss) env.scoreboard.expect_report(e);
        failed_expect[s].push_back(e);

        render(s, good[s][k]);
        e = tb_model::predict(good[s][k]);
        env.scoreboard.expect_report(e);
        good_expect[s].push_back(e);
        board.outcomes.expect_burst(good[s][k]);
        dump(s, good[s][k]);
      end
      env.driver.push(s, stream[s]);
      tail.delete();
      tb_channel::render_gap(4 * 48, load.sigma_of(good[s][$]), {$urandom, $urandom}, tail);
      env.driver.push(s, tail);
    end
  endfunction

  // A lost good burst leaves its report outstanding, so we stop waiting well past the latency
  // limit and let the checks name it
  task drain();
    longint deadline;
    while (!env.driver.idle()) #(10 * 1000);
    deadline = tb_log::cycle() + 60000;
    while (env.scoreboard.outstanding() != 0 && tb_log::cycle() < deadline) #(10 * 1000);
    #(10 * 3000);
    watching = 0;
    wait (stopped);
    board.outcomes.close();
    $fclose(dump_file);
  endtask

  function string outcome_of(tb_expect e);
    if (e.received == null) return "no report";
    return $sformatf("%s toa %0d", e.received.status() == 0 ? "ok" : e.received.status() == 1 ? "rs_fail" :
                     e.received.status() == 2 ? "hdr_fail" : "truncated", e.received.toa());
  endfunction

  function bit good_right(tb_expect e);
    if (e.received == null || e.received.status() != int'(StatusOk)) return 0;
    if (e.received.bytes.size() != e.bytes.size()) return 0;
    foreach (e.bytes[j]) if (e.received.bytes[j] != e.bytes[j]) return 0;
    return 1;
  endfunction

  // After a truncation past the header detection is held off to the failed burst's last sample,
  // so there is one detection from the search start to the failed burst's preamble end, none
  // inside the failed burst, and one from its last sample to the good burst's preamble end. With
  // the lowest thresholds a detection can fall on the tail of the burst before, ahead of the
  // preamble.
  function string check_held(int s, tb_burst f, tb_burst g, output longint good_point);
    longint failed_end = f.preamble_start() + 4 * PreambleSymbols + 16;
    longint good_end = g.preamble_start() + 4 * PreambleSymbols + 16;
    longint point;
    int early = 0;
    int during = 0;
    int late = 0;
    string verdict = "";
    good_point = -1;
    foreach (detections[s][n]) begin
      point = detections[s][n];
      if (point < search_start[g.id] || point > good_end) continue;
      if (point <= failed_end) early++;
      else if (point <= f.last_sample_index) during++;
      else begin
        late++;
        good_point = point;
      end
    end
    if (early != 1) verdict = {verdict, $sformatf(", %0d detections up to the failed preamble's end", early)};
    if (during != 0) verdict = {verdict, $sformatf(", %0d detections inside the failed burst", during)};
    if (late != 1) verdict = {verdict, $sformatf(", %0d detections from the failed burst's end to the good preamble's end", late)};
    return verdict;
  endfunction

  virtual function string pair_note(int s, int k);
    return "";
  endfunction

  function void check_pair(int s, int k);
    tb_burst f = failed[s][k];
    tb_burst g = good[s][k];
    longint point;
    longint good_point;
    int links = 0;
    string points = "";
    string verdict;
    foreach (detections[s][n]) begin
      point = detections[s][n];
      if (point >= search_start[g.id] && point <= g.last_sample_index) points = {points, $sformatf(" %0d", point)};
    end
    if (failure_of[s] == FailCarrierDrop) verdict = check_held(s, f, g, good_point);
    else verdict = check_chain(s, search_start[g.id], f, g, good_point, links);
    if (!good_right(good_expect[s][k])) verdict = {verdict, ", good burst not ok with every byte right"};
    if (failure_of[s] != FailUwMiss && failed_expect[s][k].received == null) begin
      verdict = {verdict, ", no report for the failed burst"};
    end

    $display("HOLDOFF %s ch %0d pair %0d: failed %0d (%s, f %0d ppm, %s, amp %0d, samples %0d to %0d%s), good %0d (amp %0d, %s, preamble from %0d, last %0d), threshold %0d (%s): failed %s, good %s, detections after%s (good burst %0d samples from its preamble, %0d preamble symbols in its FFT window, %0d failed links%s)%s",
             failure_of[s].name(), s, k, f.id, alternating_of[f.id] ? "alternating" : "random", f.freq_micro,
             f.noise_free ? "noise-free" : $sformatf("%0.2f dB", f.esn0_db()), f.amplitude, f.first_index,
             f.last_sample_index, f.carrier_drop_symbol >= 0 ? $sformatf(", carrier drop at symbol %0d", f.carrier_drop_symbol) : "",
             g.id, g.amplitude, g.noise_free ? "noise-free" : $sformatf("%0.2f dB", g.esn0_db()), g.preamble_start(),
             g.last_sample_index, thresholds[s], rule_of[s].name(),
             failure_of[s] == FailUwMiss ? "no report expected" : outcome_of(failed_expect[s][k]), outcome_of(good_expect[s][k]),
             points, good_point < 0 ? 0 : good_point - g.preamble_start(), good_point < 0 ? 0 : preamble_held(good_point, g),
             links, pair_note(s, k), verdict == "" ? "" : {" FAILED", verdict});
    verdict_of[f.id] = verdict;
    if (verdict != "") begin
      failed_pairs++;
      tb_log::error($sformatf("ch %0d pair %0d%s", s, k, verdict), $sformatf("chain ch %0d pair %0d", s, k));
    end
  endfunction

  // Every detection that does not start a burst is a failed peak test, and there are none while
  // a truncated burst is held off
  task check_channel(int s);
    bit [31:0] value;
    bit [31:0] detects;
    int count = failed[s].size();
    int passes;
    int uw_misses = failure_of[s] == FailUwMiss ? count : 0;
    int hdr_fails = failure_of[s] == FailHeader ? count : 0;
    int truncations = failure_of[s] == FailCarrierDrop ? count : 0;
    env.regs.read_channel(s, tb_register_bfm::ChOk, value);
    if (value != count) tb_log::error($sformatf("ch %0d: CH_OK %0d, expected %0d", s, value, count));
    env.regs.read_channel(s, tb_register_bfm::ChHdrFail, value);
    if (value != hdr_fails) tb_log::error($sformatf("ch %0d: CH_HDR_FAIL %0d, expected %0d", s, value, hdr_fails));
    env.regs.read_channel(s, tb_register_bfm::ChTruncated, value);
    if (value != truncations) tb_log::error($sformatf("ch %0d: CH_TRUNCATED %0d, expected %0d", s, value, truncations));
    env.regs.read_channel(s, tb_register_bfm::ChUwMiss, value);
    if (value != uw_misses) tb_log::error($sformatf("ch %0d: CH_UW_MISS %0d, expected %0d", s, value, uw_misses));
    env.regs.read_channel(s, tb_register_bfm::ChDetect, detects);
    env.regs.read_channel(s, tb_register_bfm::ChPeakFail, value);
    if (failure_of[s] == FailCarrierDrop && value != 0) tb_log::error($sformatf("ch %0d: CH_PEAK_FAIL %0d", s, value));
    passes = 2 * count + trailing(s, good[s][$].last_sample_index);
    if (detects - value != passes) begin
      tb_log::error($sformatf("ch %0d: CH_DETECT %0d less CH_PEAK_FAIL %0d, expected %0d", s, detects, value, passes));
    end
    env.regs.read_channel(s, tb_register_bfm::ChDropped, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_DROPPED %0d", s, value));
  endtask

  function int pair_total();
    pair_total = 0;
    for (int s = 0; s < active; s++) pair_total += failed[s].size();
  endfunction

  task run();
    active = env.channels < 8 ? env.channels : 8;
    plan();
    for (int s = 0; s < active; s++) begin
      thresholds[s] = threshold_of(s);
      tb_log::note($sformatf("ch %0d: %s, threshold %0d (%s), noise power %0.0f", s,
                             level_of[s] < 0 ? "noise-free" : $sformatf("%0.2f dB", level_of[s] / 4.0),
                             thresholds[s], rule_of[s].name(), 2.0 * load.sigma_of(good[s][0]) ** 2));
      load.setup(s, thresholds[s]);
    end
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    send_all();
    watch();
    drain();
    for (int s = 0; s < active; s++) begin
      foreach (failed[s][k]) check_pair(s, k);
      check_channel(s);
    end
    $display("HOLDOFF %s: %0d of %0d pairs failed", name, failed_pairs, pair_total());
  endtask

endclass
