// Good bursts found by a chain link whose FFT window holds only the start of their preamble

class tb_chain_coarse extends tb_chain_tests;

  localparam int FullRounds = 8;
  localparam int LinkSymbols = 136;
  localparam int HeldFirst = 21;
  localparam int HeldLast = 50;
  localparam int OffsetMicro = 40000;
  localparam int ShortestPayload = 140;
  localparam int LongestData = 40;
  localparam int FftStart = 32;
  localparam int FftPoints = 128;
  localparam int Windows = 6;
  localparam int Slack = 2;
  localparam int Phases = 8;
  localparam int Draws = 64;
  localparam real WantedBins = 1.1;
  localparam real PassMargin = 1.1;
  localparam real ThresholdShare = 0.6;
  localparam real Pi = 3.141592653589793;

  // The failed burst at rate 2/3 with RS(255,239), I = 1 and k' = 16 has 197 payload symbols.
  // With its preamble from sample 120 and the good preamble from sample 2520.8, the second link's
  // FFT window ends about 38 symbols into the good preamble.
  localparam int CaseLead = 30;
  localparam int CaseGuard = 37;
  localparam int CaseFailedMicro = 12750;
  localparam int CaseGoodMicro = -3290;
  localparam int CaseGoodStep = 819;

  int level_of[Slots];
  int amplitude_of[Slots];
  bit wanted[int];
  bit selected[int];
  real held_of[int];
  real error_of[int];
  int resume_of[int];
  int selected_pairs;
  int lost_good;
  int lost_selected;

  // Window spectra of the failed burst's signal, the good burst's signal and the noise of both,
  // each at carrier phase zero
  real spectrum_re[3][Windows][FftPoints];
  real spectrum_im[3][Windows][FftPoints];
  real cosine[FftPoints];
  real sine[FftPoints];

  function new(tb_env env, string name);
    super.new(env, name);
    env.cycle_limit = 200000000;
    rounds = FullRounds;
    void'($value$plusargs("rounds=%d", rounds));
    for (int k = 0; k < FftPoints; k++) begin
      cosine[k] = $cos(2.0 * Pi * k / FftPoints);
      sine[k] = $sin(2.0 * Pi * k / FftPoints);
    end
  endfunction

  static task start(tb_env env, string name);
    tb_chain_coarse test = new(env, name);
    test.run();
  endtask

  // Bursts

  function int payload_symbols(tb_burst b);
    return (tb_conv::coded_length(8 * b.depth * b.codeword_bytes() + 6, b.rate) + 1) / 2;
  endfunction

  // Search resumes after hdr_fail where the symbol after the header would be fetched, and the
  // first link is taken there. Counted from the failed burst's first sample.
  function int resume_point(tb_burst f);
    return 4 * (f.lead_symbols + tb_tests_load::HeaderEndSymbols) + int'(f.timing_step / 1024) + 1;
  endfunction

  // With held given, an inner rate, RS code and k' whose payload lasts past the first link's
  // window and a guard that puts the second link's window end held symbols into the good preamble
  function tb_burst new_failed(int s, int amplitude, int held = -1);
    tb_burst b = env.new_burst(s);
    int fits[$];
    if (!b.randomize() with {depth == 1;}) env.fail_now("burst randomize failed");
    while (held >= 0 && fits.size() == 0) begin
      b.rate = $urandom_range(4, 0);
      b.rs_code = 1'($urandom_range(1, 0));
      for (int k = 1; k <= LongestData; k++) begin
        b.kprime = k;
        if (payload_symbols(b) >= ShortestPayload && payload_symbols(b) <= 2 * LinkSymbols - GuardSymbols - held) begin
          fits.push_back(k);
        end
      end
    end
    if (held >= 0) begin
      b.kprime = fits[$urandom_range(fits.size() - 1, 0)];
      b.fill_payload();
      b.guard_symbols = 2 * LinkSymbols - payload_symbols(b) - held;
    end
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.noise_free = level_of[s] < 0;
    if (level_of[s] >= 0) b.esn0_qdb = level_of[s];
    b.amplitude = amplitude;
    b.header_fault = HeaderBadCrc;
    return b;
  endfunction

  function tb_burst new_good(int s, int amplitude);
    tb_burst b = good_burst(s, amplitude, level_of[s]);
    b.phase_mdeg = $urandom_range(359999, 0);
    return b;
  endfunction

  // Prediction

  // One burst alone at phase zero, with or without its noise, over the pair's samples from first
  function void take(tb_burst b, longint origin, bit noisy, int first, ref real re[], ref real im[]);
    bit [31:0] words[$];
    int phase = b.phase_mdeg;
    bit quiet = b.noise_free;
    longint at;
    b.phase_mdeg = 0;
    b.noise_free = quiet || !noisy;
    tb_channel::render(b, origin, words);
    b.phase_mdeg = phase;
    b.noise_free = quiet;
    foreach (re[n]) begin
      at = first + n - origin;
      re[n] = 0.0;
      im[n] = 0.0;
      if (at >= 0 && at < words.size()) begin
        re[n] = real'($signed(words[at][11:0]));
        im[n] = real'($signed(words[at][27:16]));
      end
    end
  endfunction

  // DFT of the sums of four over the FFT window of a detection at start
  function void transform(int part, int window, const ref real re[], const ref real im[], input int start);
    real sum_re[FftPoints];
    real sum_im[FftPoints];
    int turn;
    for (int m = 0; m < FftPoints; m++) begin
      sum_re[m] = 0.0;
      sum_im[m] = 0.0;
      for (int i = 0; i < 4; i++) begin
        sum_re[m] += re[start+FftStart+4*m+i];
        sum_im[m] += im[start+FftStart+4*m+i];
      end
    end
    for (int k = 0; k < FftPoints; k++) begin
      spectrum_re[part][window][k] = 0.0;
      spectrum_im[part][window][k] = 0.0;
      for (int m = 0; m < FftPoints; m++) begin
        turn = (k * m) % FftPoints;
        spectrum_re[part][window][k] += sum_re[m] * cosine[turn] + sum_im[m] * sine[turn];
        spectrum_im[part][window][k] += sum_im[m] * cosine[turn] - sum_re[m] * sine[turn];
      end
    end
  endfunction

  // Windows 0 to 2 are the first link's at R - 2, R and R + 2, windows 3 to 5 the second link's
  function void prepare(tb_burst f, tb_burst g);
    int resume = resume_point(f);
    int first = resume - Slack;
    int count = 2 * LinkSamples + 2 * Slack;
    longint origin[2];
    tb_burst both[2];
    real signal_re[];
    real signal_im[];
    real noisy_re[];
    real noisy_im[];
    real noise_re[];
    real noise_im[];
    f.transmit();
    g.transmit();

    // The windows end inside the good preamble, so the rest of the good burst is left out here
    // and comes back with the next transmit
    while (g.num_symbols() > PreambleSymbols) begin
      void'(g.sym_i.pop_back());
      void'(g.sym_q.pop_back());
    end
    both = '{f, g};
    origin = '{0, 4 * (f.lead_symbols + f.num_symbols() + f.guard_symbols)};
    signal_re = new[count];
    signal_im = new[count];
    noisy_re = new[count];
    noisy_im = new[count];
    noise_re = new[count];
    noise_im = new[count];
    for (int part = 0; part < 2; part++) begin
      take(both[part], origin[part], 0, first, signal_re, signal_im);
      for (int w = 0; w < Windows; w++) transform(part, w, signal_re, signal_im, (w / 3) * LinkSamples + (w % 3) * Slack);
      if (both[part].noise_free) continue;
      take(both[part], origin[part], 1, first, noisy_re, noisy_im);
      foreach (noise_re[n]) begin
        noise_re[n] += noisy_re[n] - signal_re[n];
        noise_im[n] += noisy_im[n] - signal_im[n];
      end
    end
    for (int w = 0; w < Windows; w++) transform(2, w, noise_re, noise_im, (w / 3) * LinkSamples + (w % 3) * Slack);
    resume_of[g.id] = resume;
  endfunction

  // Coarse frequency in cycles per symbol and 8 peak / total, by the acquisition rule
  function void acquire(int window, int phase_a, int phase_b, int acq_bins, output real coarse, output real ratio);
    real power[FftPoints];
    real total = 0.0;
    real turn_a = 2.0 * Pi * phase_a / 360000.0;
    real turn_b = 2.0 * Pi * phase_b / 360000.0;
    real value_re;
    real value_im;
    real centre;
    real minus;
    real plus;
    real curvature;
    real delta;
    real cos_a = $cos(turn_a);
    real sin_a = $sin(turn_a);
    real cos_b = $cos(turn_b);
    real sin_b = $sin(turn_b);
    int peak = -acq_bins;
    for (int k = 0; k < FftPoints; k++) begin
      value_re = cos_a * spectrum_re[0][window][k] - sin_a * spectrum_im[0][window][k] + cos_b * spectrum_re[1][window][k] -
          sin_b * spectrum_im[1][window][k] + spectrum_re[2][window][k];
      value_im = sin_a * spectrum_re[0][window][k] + cos_a * spectrum_im[0][window][k] + sin_b * spectrum_re[1][window][k] +
          cos_b * spectrum_im[1][window][k] + spectrum_im[2][window][k];
      power[k] = value_re ** 2 + value_im ** 2;
      total += power[k];
    end
    for (int bin = -acq_bins; bin <= acq_bins; bin++) begin
      if (power[(bin+FftPoints)%FftPoints] > power[(peak+FftPoints)%FftPoints]) peak = bin;
    end
    centre = power[(peak+FftPoints)%FftPoints];
    minus = power[(peak-1+FftPoints)%FftPoints];
    plus = power[(peak+1+FftPoints)%FftPoints];
    curvature = 2.0 * centre - minus - plus;
    if (curvature <= 0.0 || (plus - minus > curvature) || (minus - plus > curvature)) delta = plus > minus ? 0.5 : -0.5;
    else delta = (plus - minus) / (2.0 * curvature);
    coarse = (peak + delta) / FftPoints;
    ratio = total > 0.0 ? 8.0 * centre / total : 0.0;
  endfunction

  // Smallest coarse error of the second link in bins over its three windows, or 0 when a first
  // link's window might pass or a second link's might fail. The error at R + 544 comes back in
  // centre_error.
  function real link_error(tb_burst f, tb_burst g, int phase_a, int phase_b, output real centre_error);
    real coarse;
    real ratio;
    real error;
    real smallest = 1e9;
    for (int w = 0; w < Windows; w++) begin
      acquire(w, phase_a, phase_b, env.acq_bins[g.channel], coarse, ratio);
      error = (coarse - g.freq_micro * 1e-6) * FftPoints;
      if (w == 4) centre_error = error;
      if (w < 3 && ratio * PassMargin >= 1.0) smallest = 0.0;
      if (w >= 3 && ratio < PassMargin) smallest = 0.0;
      if (w >= 3 && error < 0.0) error = -error;
      if (w >= 3 && error < smallest) smallest = error;
    end
    return smallest;
  endfunction

  // Phases from a random start in eighths of a turn, in random order, until the second link's
  // coarse frequency is more than WantedBins off at every window. Returns whether one was found,
  // leaving the phases of the best pair otherwise. Without search the drawn phases stay.
  function bit choose_phases(tb_burst f, tb_burst g, bit search);
    int order[$];
    int base_a = $urandom_range(359999, 0);
    int base_b = $urandom_range(359999, 0);
    int phase_a;
    int phase_b;
    real error;
    real centre_error;
    real best = -1.0;
    prepare(f, g);
    if (!search) begin
      centre_error = 0.0;
      void'(link_error(f, g, f.phase_mdeg, g.phase_mdeg, centre_error));
      error_of[g.id] = centre_error;
      return 0;
    end
    for (int c = 0; c < Phases * Phases; c++) order.push_back(c);
    order.shuffle();
    foreach (order[c]) begin
      phase_a = (base_a + 360000 / Phases * (order[c] / Phases)) % 360000;
      phase_b = (base_b + 360000 / Phases * (order[c] % Phases)) % 360000;
      centre_error = 0.0;
      error = link_error(f, g, phase_a, phase_b, centre_error);
      if (error <= best) continue;
      best = error;
      f.phase_mdeg = phase_a;
      g.phase_mdeg = phase_b;
      error_of[g.id] = centre_error;
      if (error > WantedBins) return 1;
    end
    return 0;
  endfunction

  // Plans

  // The case with the numbers above goes first on channels 0 and 1, noise-free and at 10 dB, and
  // only its data and carrier phases are drawn
  function void add_case(int s);
    tb_burst f;
    tb_burst g;
    bit found = 0;
    for (int d = 0; d < Draws && !found; d++) begin
      f = new_failed(s, amplitude_of[s]);
      f.rate = 1;
      f.rs_code = 1;
      f.kprime = 16;
      f.fill_payload();
      f.lead_symbols = CaseLead;
      f.timing_step = 0;
      f.guard_symbols = CaseGuard;
      f.freq_micro = CaseFailedMicro;
      g = new_good(s, amplitude_of[s]);
      g.freq_micro = CaseGoodMicro;
      g.timing_step = CaseGoodStep;
      found = choose_phases(f, g, 1);
    end
    pair(s, f, g, "197 payload and 37 guard symbols");
    wanted[g.id] = 1;
    finish_pair(f, g, found);
  endfunction

  // Every other pair keeps its first draw, so that the offsets and phases of a plain random pair
  // come into the test as well
  function void add_pair(int s, bit select);
    tb_burst f;
    tb_burst g;
    int amplitude = amplitude_of[s] + $urandom_range(amplitude_of[s] / 8, 0);
    int held;
    bit found = 0;
    for (int d = 0; d < (select ? Draws : 1) && !found; d++) begin
      held = $urandom_range(HeldLast, HeldFirst);
      f = new_failed(s, amplitude, held);
      f.freq_micro = $urandom_range(2 * OffsetMicro, 0) - OffsetMicro;
      g = new_good(s, amplitude);
      g.freq_micro = $urandom_range(2 * OffsetMicro, 0) - OffsetMicro;
      found = choose_phases(f, g, select);
    end
    pair(s, f, g, select ? "drawn for a coarse error" : "random");
    if (select) wanted[g.id] = 1;
    finish_pair(f, g, found);
  endfunction

  function void finish_pair(tb_burst f, tb_burst g, bit found);
    real good_preamble = 4.0 * (f.lead_symbols + f.num_symbols() + f.guard_symbols) + (g.timing_step + 0.5) / 1024.0;
    held_of[g.id] = (resume_of[g.id] + 2 * LinkSamples - 1 - good_preamble) / 4.0;
    if (found) begin
      selected[g.id] = 1;
      selected_pairs++;
    end
  endfunction

  // Even channels noise-free, odd ones at 10 dB. ACQ_RANGE is 8 bins on channels 0, 1, 4 and 5
  // and 16 on the others, and the threshold 0.6 of the weakest preamble's power.
  function void plan_pairs();
    int rates[4] = '{64000, 512000, 128000, 256000};
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), (s / 2) % 2 == 0 ? 8 : 16);
      level_of[s] = s % 2 == 0 ? -1 : 40;
      amplitude_of[s] = $urandom_range(850, 160);
      thresholds[s] = int'(ThresholdShare * 2.0 * amplitude_of[s] ** 2);
      for (int k = 0; k < rounds; k++) begin
        if (k == 0 && s < 2) add_case(s);
        else add_pair(s, (k + s) % 2 == 0);
      end
    end
  endfunction

  // Checks

  // The chain rule of the hold-off tests, and for a selected pair the link that finds the good
  // burst must be the planned one
  function void check_coarse_pair(int s, int k);
    tb_burst f = failed[s][k];
    tb_burst g = good[s][k];
    longint good_point;
    int links;
    real held = -1.0;
    string points = "";
    string verdict;
    foreach (detections[s][n]) begin
      if (detections[s][n] >= search_start[g.id] && detections[s][n] <= g.last_sample_index) begin
        points = {points, $sformatf(" %0d", detections[s][n])};
      end
    end
    verdict = tb_review_holdoff::chain_verdict(detections[s], search_start[g.id], f, g, good_point, links);
    if (good_point >= 0) held = (good_point + LinkSamples - 1 - (g.preamble_start() + (g.timing_step + 0.5) / 1024.0)) / 4.0;
    if (selected.exists(g.id) && (held < held_of[g.id] - 8.0 || held > held_of[g.id] + 8.0)) begin
      verdict = {verdict, ", good burst not found by the planned link"};
    end
    if (board.lost.exists(g.id)) begin
      verdict = {", good burst lost", verdict};
      lost_good++;
      if (selected.exists(g.id)) lost_selected++;
    end
    if (board.lost.exists(f.id)) verdict = {verdict, ", failed burst not reported"};
    if (verdict != "" && k > 0 && board.lost.exists(good[s][k-1].id)) verdict = {verdict, ", behind a lost good burst"};
    $display("CHAIN %s ch %0d pair %0d, %s: failed %0d (rate %0d RS %0d k' %0d, %0d payload symbols, guard %0d, %s, amp %0d, f %0d ppm, phase %0d mdeg, samples %0d to %0d) %s, good %0d (rate %0d, f %0d ppm, phase %0d mdeg, preamble at %0d) %s, second link planned %0.1f symbols into the preamble with coarse error %0.2f bins%s, found by a link %0.1f symbols in, detections after%s%s",
             name, s, k, label_of[g.id], f.id, f.rate, f.rs_code, f.kprime, payload_symbols(f), f.guard_symbols,
             f.noise_free ? "noise-free" : $sformatf("%0.2f dB", f.esn0_db()), f.amplitude, f.freq_micro, f.phase_mdeg,
             f.first_index, f.last_sample_index, outcome_of(f), g.id, g.rate, g.freq_micro, g.phase_mdeg,
             g.preamble_start(), outcome_of(g), held_of[g.id], error_of[g.id],
             wanted.exists(g.id) && !selected.exists(g.id) ? $sformatf(" (no draw reached %0.2f bins)", WantedBins) : "",
             held, points, verdict == "" ? "" : {" FAILED", verdict});
    if (verdict != "") begin
      failed_pairs++;
      tb_log::error($sformatf("ch %0d pair %0d%s", s, k, verdict));
    end
  endfunction

  // Every link that does not find a burst fails its peak test, and no search misses its UW
  task check_links(int s);
    bit [31:0] value;
    bit [31:0] detects;
    int passes = 2 * good[s].size();
    foreach (detections[s][n]) if (detections[s][n] > good[s][$].last_sample_index) passes++;
    env.regs.read_channel(s, tb_register_bfm::ChUwMiss, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_UW_MISS %0d", s, value));
    env.regs.read_channel(s, tb_register_bfm::ChDetect, detects);
    env.regs.read_channel(s, tb_register_bfm::ChPeakFail, value);
    if (detects - value != passes) begin
      tb_log::error($sformatf("ch %0d: CH_DETECT %0d less CH_PEAK_FAIL %0d, expected %0d", s, detects, value, passes));
    end
  endtask

  // As render_pair, but a hdr_fail report's Es/N0 is not held to the limit. It comes from the 46
  // header symbols alone and often misses the limit, which the hold-off tests check already.
  function void send_pair(int s, int k);
    tb_burst f = failed[s][k];
    tb_burst g = good[s][k];
    tb_expect e;
    search_start[g.id] = k == 0 ? stream_base[s] : good[s][k-1].last_sample_index + 1;
    render(s, f);
    e = tb_model::predict(f);
    e.check_esn0 = 0;
    env.scoreboard.expect_report(e);
    render(s, g);
    env.scoreboard.expect_report(tb_model::predict(g));
    board.outcomes.expect_burst(g);
  endfunction

  task run();
    plan_pairs();
    for (int s = 0; s < active; s++) begin
      tb_log::note($sformatf("ch %0d: %s, ACQ_RANGE %0d, amplitude %0d, threshold %0d", s,
                             level_of[s] < 0 ? "noise-free" : $sformatf("%0.2f dB", level_of[s] / 4.0), env.acq_bins[s],
                             amplitude_of[s], thresholds[s]));
      load.setup(s, thresholds[s]);
      stream_base[s] = env.driver.queued[s];
      foreach (failed[s][k]) begin
        send_pair(s, k);
        dump(s, good[s][k]);
      end
      gap(s, 4 * TailSymbols, load.sigma_of(good[s][$]));
      push_rest(s);
      launched[s] = good[s].size();
    end
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    serve();
    drain();
    for (int s = 0; s < active; s++) begin
      foreach (good[s][k]) check_coarse_pair(s, k);
      check_channel(s);
      check_links(s);
    end
    $display("CHAIN %s: %0d of %0d good bursts lost, %0d of them among the %0d drawn with a coarse error above %0.2f bins, %0d of %0d pairs failed",
             name, lost_good, active * rounds, lost_selected, selected_pairs, WantedBins, failed_pairs, active * rounds);
  endtask

endclass
