// Good bursts whose first detection comes from a window that opens on another burst's payload

class tb_coarse_window extends tb_chain_tests;

  localparam int FftStart = 32;
  localparam int FftPoints = 128;
  localparam int AcqBins = 16;
  localparam int CaseFields = 28;
  localparam int KeyedFields = 33;
  localparam int Deadline = 60000;
  localparam real MatchBins = 0.02;
  localparam real Pi = 3.141592653589793;

  // Cases as the file gives them, sample numbers counted from the sample where search begins
  int level_of[$];
  int threshold_of[$];
  int uw_of[$];
  longint open_of[$];
  real planned_x[$];
  real planned_error[$];
  real noisy_share[$];
  tb_burst earlier_of[$];
  tb_burst burst_of[$];

  // Per case, from the samples sent
  longint base_of[];
  longint point_of[];
  real error_of[];
  real ratio_of[];
  int cases;

  real cosine[FftPoints];
  real sine[FftPoints];

  function new(tb_env env, string name);
    super.new(env, name);
    env.cycle_limit = 200000000;
    rounds = 0;
    void'($value$plusargs("rounds=%d", rounds));
    for (int k = 0; k < FftPoints; k++) begin
      cosine[k] = $cos(2.0 * Pi * k / FftPoints);
      sine[k] = $sin(2.0 * Pi * k / FftPoints);
    end
  endfunction

  static task start(tb_env env, string name);
    tb_coarse_window test = new(env, name);
    test.run();
  endtask

  // Case file

  static function int token_count(string text);
    int count = 0;
    bit inside_token = 0;
    foreach (text[i]) begin
      bit space = text[i] inside {" ", "\t", "\n", "\r"};
      if (!space && !inside_token) count++;
      inside_token = !space;
    end
    return count;
  endfunction

  function void read_cases();
    string folder;
    string text;
    string data;
    int file;
    int index;
    int level;
    int threshold;
    int uw;
    longint open_at;
    int a_lead, a_timing, a_amplitude, a_freq, a_phase, a_rate, a_rs, a_kprime, a_depth, a_spare, a_crc_bit;
    int b_timing, b_amplitude, b_freq, b_phase, b_rate, b_rs, b_kprime, b_depth;
    real x;
    real error;
    real share;
    int rotation;
    longint unsigned a_key;
    longint unsigned b_key;
    int b_spare;
    string b_data;
    int fields;
    tb_burst a;
    tb_burst b;
    if (!$value$plusargs("cases=%s", folder)) env.fail_now("no +cases folder given");
    file = $fopen({folder, "/", name, ".txt"}, "r");
    if (file == 0) env.fail_now({"cannot open ", folder, "/", name, ".txt"});
    while ($fgets(text, file)) begin
      if (text.len() < 2 || text[0] == "#") continue;
      rotation = 0;
      a_key = 0;
      b_key = 0;
      // $sscanf gives -1 for a line that ends before its format, so the short lines without
      // noise keys get their own format
      if (token_count(text) == KeyedFields) begin
        fields = $sscanf(text, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d %f %f %f %d %h %h %d %s",
                         index, level, threshold, uw, open_at, a_lead, a_timing, a_amplitude, a_freq, a_phase, a_rate,
                         a_rs, a_kprime, a_depth, a_spare, a_crc_bit, data, b_timing, b_amplitude, b_freq, b_phase,
                         b_rate, b_rs, b_kprime, b_depth, x, error, share, rotation, a_key, b_key, b_spare, b_data);
      end else begin
        fields = $sscanf(text, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %d %d %d %d %d %d %d %d %f %f %f",
                         index, level, threshold, uw, open_at, a_lead, a_timing, a_amplitude, a_freq, a_phase, a_rate,
                         a_rs, a_kprime, a_depth, a_spare, a_crc_bit, data, b_timing, b_amplitude, b_freq, b_phase,
                         b_rate, b_rs, b_kprime, b_depth, x, error, share);
      end
      if (!(fields inside {CaseFields, KeyedFields}) || index != cases) begin
        env.fail_now($sformatf("case file line unreadable: %s", text));
      end

      // The earlier burst with every field from the file and its noise matched to the good one's
      a = env.new_burst(0);
      a.rate = a_rate;
      a.rs_code = 1'(a_rs);
      a.kprime = a_kprime;
      a.depth = a_depth;
      a.fill_payload();
      if (data.len() != 2 * a_depth * a_kprime) env.fail_now($sformatf("case %0d: %0d data digits", index, data.len()));
      foreach (a.data[c]) foreach (a.data[c][j]) a.data[c][j] = data.substr(2 * (c * a_kprime + j), 2 * (c * a_kprime + j) + 1).atohex();
      a.spare = 17'(a_spare);
      a.header_fault = HeaderBadCrc;
      a.noise_seed = 8 * $urandom_range(1 << 24, 0) + a_crc_bit;
      a.lead_symbols = a_lead;
      a.timing_step = a_timing;
      a.guard_symbols = GuardSymbols;
      a.amplitude = a_amplitude;
      a.freq_micro = a_freq;
      a.phase_mdeg = a_phase;
      a.fixed_noise_key = a_key;
      a.noise_free = level < 0;
      if (level >= 0) begin
        a.esn0_qdb = level + int'($floor(80.0 * $log10(real'(a_amplitude) / b_amplitude) + 0.5));
        if (int'(a.esn0_qdb) < 0) a.esn0_qdb = 0;
      end

      // The good burst draws its data, spare bits and noise where the file does not give them
      b = env.new_burst(0);
      if (!b.randomize() with {
            rate == b_rate;
            rs_code == b_rs;
            kprime == b_kprime;
            depth == b_depth;
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.lead_symbols = 0;
      b.timing_step = b_timing;
      b.guard_symbols = GuardSymbols;
      b.amplitude = b_amplitude;
      b.freq_micro = b_freq;
      b.phase_mdeg = b_phase;
      if (fields == KeyedFields) begin
        if (b_data.len() != 2 * b_depth * b_kprime) env.fail_now($sformatf("case %0d: %0d data digits", index, b_data.len()));
        foreach (b.data[c]) foreach (b.data[c][j]) b.data[c][j] = b_data.substr(2 * (c * b_kprime + j), 2 * (c * b_kprime + j) + 1).atohex();
        b.spare = 17'(b_spare);
        b.fixed_noise_key = b_key;
      end
      b.uw_rotation = rotation;
      b.noise_free = level < 0;
      if (level >= 0) b.esn0_qdb = level;

      level_of.push_back(level);
      threshold_of.push_back(threshold);
      uw_of.push_back(uw);
      open_of.push_back(open_at);
      planned_x.push_back(x);
      planned_error.push_back(error);
      noisy_share.push_back(share);
      earlier_of.push_back(a);
      burst_of.push_back(b);
      cases++;
    end
    $fclose(file);
    if (cases == 0) env.fail_now("the case file holds no case");
  endfunction

  // Prediction

  function real sample_of(int s, longint n, bit imaginary);
    bit [31:0] word = stream[s][n-stream_base[s]];
    return imaginary ? real'($signed(word[27:16])) : real'($signed(word[11:0]));
  endfunction

  // Detection point by the energy detector from the case's first sample, then the coarse error
  // in bins and 8 P0 / total by the acquisition rule, both on the samples as sent
  function void predict(int s, int k);
    longint base = base_of[k];
    longint last = stream_base[s] + stream[s].size();
    longint point = -1;
    real level = 0.0;
    real energy;
    real sum_re[FftPoints];
    real sum_im[FftPoints];
    real power[FftPoints];
    real value_re;
    real value_im;
    real total = 0.0;
    real minus;
    real plus;
    real curvature;
    real delta;
    int turn;
    int peak = -AcqBins;
    for (longint n = base; n + 4 <= last && point < 0; n += 4) begin
      energy = 0.0;
      for (int i = 0; i < 4; i++) energy += sample_of(s, n + i, 0) ** 2 + sample_of(s, n + i, 1) ** 2;
      level += (energy / 4.0 - level) / 16.0;
      if (level >= threshold_of[k] && n + 4 >= base + open_of[k]) point = n + 4;
    end
    point_of[k] = point;
    if (point < 0 || point + FftStart + 4 * FftPoints > last) return;
    for (int m = 0; m < FftPoints; m++) begin
      sum_re[m] = 0.0;
      sum_im[m] = 0.0;
      for (int i = 0; i < 4; i++) begin
        sum_re[m] += sample_of(s, point + FftStart + 4 * m + i, 0);
        sum_im[m] += sample_of(s, point + FftStart + 4 * m + i, 1);
      end
    end
    for (int bin = 0; bin < FftPoints; bin++) begin
      value_re = 0.0;
      value_im = 0.0;
      for (int m = 0; m < FftPoints; m++) begin
        turn = (bin * m) % FftPoints;
        value_re += sum_re[m] * cosine[turn] + sum_im[m] * sine[turn];
        value_im += sum_im[m] * cosine[turn] - sum_re[m] * sine[turn];
      end
      power[bin] = value_re ** 2 + value_im ** 2;
      total += power[bin];
    end
    for (int bin = -AcqBins; bin <= AcqBins; bin++) begin
      if (power[(bin+FftPoints)%FftPoints] > power[(peak+FftPoints)%FftPoints]) peak = bin;
    end
    minus = power[(peak-1+FftPoints)%FftPoints];
    plus = power[(peak+1+FftPoints)%FftPoints];
    curvature = 2.0 * power[(peak+FftPoints)%FftPoints] - minus - plus;
    if (curvature <= 0.0 || plus - minus > curvature || minus - plus > curvature) delta = plus > minus ? 0.5 : -0.5;
    else delta = (plus - minus) / (2.0 * curvature);
    error_of[k] = peak + delta - burst_of[k].freq_micro * 1e-6 * FftPoints;
    ratio_of[k] = total > 0.0 ? 8.0 * power[(peak+FftPoints)%FftPoints] / total : 0.0;
  endfunction

  // Rounds

  // The channel is idle with every earlier sample taken, so search begins at the case's first
  // sample and the groups of four start there
  virtual task start_case(int s, int k);
    int rates[4] = '{64000, 512000, 128000, 256000};
    tb_burst f = earlier_of[k];
    tb_burst g = burst_of[k];
    tb_expect e;
    env.set_channel(s, rates[s%4], uw_of[k], AcqBins);
    f.channel = 5'(s);
    g.channel = 5'(s);
    f.sym_rate = env.sym_rate[s];
    g.sym_rate = env.sym_rate[s];
    f.uw_select = 2'(uw_of[k]);
    g.uw_select = 2'(uw_of[k]);
    thresholds[s] = threshold_of[k];
    load.setup(s, threshold_of[k], 0);
    base_of[k] = stream_base[s] + stream[s].size();
    if (base_of[k] != env.driver.queued[s]) env.fail_now($sformatf("ch %0d: stream out of step", s));
    search_start[g.id] = base_of[k];
    pair(s, f, g, level_of[k] < 0 ? "noise-free" : $sformatf("%0.2f dB", level_of[k] / 4.0), 0);
    render(s, f);
    f.in_window = 0;
    render(s, g);
    e = tb_model::predict(g);
    e.rotation = g.uw_rotation;
    env.scoreboard.expect_report(e);
    board.outcomes.expect_burst(g);

    // The window closes with the good burst's last sample
    window_open[g.id] = base_of[k] + open_of[k];
    window_length[g.id] = int'((g.last_sample_index + 4 - window_open[g.id]) / 4);
    window_close[g.id] = window_open[g.id] + 4 * window_length[g.id];
    env.regs.sw_window(s, window_open[g.id], window_length[g.id]);
    gap(s, 4 * TailSymbols, load.sigma_of(g));
    dump(s, g);
    predict(s, k);
    push_rest(s);
    launched[s] = good[s].size();
  endtask

  // A good burst without its report by the deadline is lost, and every channel is then made idle
  // with its windows cancelled for the next round
  virtual task finish_round();
    longint deadline;
    bit [31:0] value;
    int cycles;
    while (!env.driver.idle()) #(10 * 1000);
    deadline = tb_log::cycle() + Deadline;
    while (env.scoreboard.outstanding() != 0 && tb_log::cycle() < deadline) #(10 * 1000);
    #(10 * 3000);
    watching = 0;
    wait (stopped);
    for (int c = 0; c < 32; c++) while (board.pending[c].size() != 0) board.give_up(board.pending[c].pop_front());
    for (int s = 0; s < active; s++) begin
      env.regs.sw_chan_cfg(s, env.sym_rate[s], env.uw_select[s], env.acq_bins[s] / 128.0, 0);
      cycles = 0;
      do begin
        env.regs.read_channel(s, tb_register_bfm::ChStatus, value);
        cycles += 10;
      end while (value[1:0] != 0 && cycles < 100000);
      if (value[1:0] != 0) tb_log::error($sformatf("ch %0d: never idle after the disable", s));
      env.regs.sw_window_cancel(s);
    end
  endtask

  // Checks

  virtual function void check_case(int s, int n, int k);
    tb_burst f = failed[s][n];
    tb_burst g = good[s][n];
    string points = "";
    string verdict = "";
    foreach (detections[s][m]) begin
      if (detections[s][m] >= window_open[g.id] && detections[s][m] <= g.last_sample_index + 4 * TailSymbols) begin
        points = {points, $sformatf(" %0d", detections[s][m] - base_of[k])};
      end
    end
    if (board.lost.exists(g.id)) verdict = ", good burst lost";

    // Noise-free, the samples sent must give the file's placement, which the model computed
    if (level_of[k] < 0 && (point_of[k] != base_of[k] + open_of[k] || error_of[k] - planned_error[k] > MatchBins ||
                            planned_error[k] - error_of[k] > MatchBins || ratio_of[k] < 1.0)) begin
      tb_log::error($sformatf("case %0d: detection at %0d with %0.3f bins and 8 P0 / total %0.3f, the file has %0d and %0.2f bins",
                              k, point_of[k] - base_of[k], error_of[k], ratio_of[k], open_of[k], planned_error[k]),
                    $sformatf("placement case %0d", k));
    end
    $display("COARSE %s case %0d ch %0d, %s: earlier %0d (rate %0d RS %0d k' %0d, amp %0d, f %0d ppm, phase %0d mdeg, preamble at %0.2f, samples 0 to %0d), good %0d (rate %0d RS %0d k' %0d I %0d, amp %0d, f %0d ppm, phase %0d mdeg, preamble at %0.2f) %s, window from %0d for %0d symbols, planned x %0.2f with %0.2f bins (%0.2f of noisy draws in range), samples sent give D %0d with %0.2f bins and 8 P0 / total %0.2f, detections at%s%s",
             name, k, s, label_of[g.id], f.id, f.rate, f.rs_code, f.kprime, f.amplitude, f.freq_micro, f.phase_mdeg,
             f.preamble_start() + (f.timing_step + 0.5) / 1024.0 - base_of[k], f.last_sample_index - base_of[k], g.id,
             g.rate, g.rs_code, g.kprime, g.depth, g.amplitude, g.freq_micro, g.phase_mdeg,
             g.preamble_start() + (g.timing_step + 0.5) / 1024.0 - base_of[k], outcome_of(g), open_of[k],
             window_length[g.id], planned_x[k], planned_error[k], noisy_share[k], point_of[k] - base_of[k], error_of[k],
             ratio_of[k], points, verdict == "" ? "" : {" FAILED", verdict});
    if (verdict != "") failed_pairs++;
  endfunction

  task run();
    int count;
    read_cases();
    count = (cases + active - 1) / active;
    if (rounds > 0 && rounds < count) count = rounds;
    base_of = new[cases];
    point_of = new[cases];
    error_of = new[cases];
    ratio_of = new[cases];
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    for (int r = 0; r < count; r++) begin
      for (int s = 0; s < active && r * active + s < cases; s++) begin
        if (r == 0) stream_base[s] = env.driver.queued[s];
        start_case(s, r * active + s);
      end
      serve();
      finish_round();
    end
    for (int s = 0; s < active; s++) begin
      foreach (good[s][n]) check_case(s, n, n * active + s);
    end
    board.outcomes.close();
    $fclose(dump_file);
    $display("COARSE %s: %0d of %0d good bursts lost, %0d noise-free", name, failed_pairs,
             count * active < cases ? count * active : cases, lost_noise_free());
  endtask

  function int lost_noise_free();
    int lost = 0;
    for (int s = 0; s < active; s++) foreach (good[s][n]) if (board.lost.exists(good[s][n].id) && good[s][n].noise_free) lost++;
    return lost;
  endfunction

endclass
