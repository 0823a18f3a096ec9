// Hold-off and Es/N0 at the edge of the acquisition range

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

  function new(tb_env env);
    this.env = env;
    load = new(env);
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

  function bit in_preamble(longint point, tb_burst b);
    return point >= b.preamble_start() && point <= b.preamble_start() + 4 * PreambleSymbols + 16;
  endfunction

  // Exactly one detection in each burst's preamble and none anywhere else
  function void check_detections(int channel);
    string line = "";
    int found;
    int owner;
    foreach (detections[channel][k]) line = {line, $sformatf(" %0d", detections[channel][k])};
    tb_log::note($sformatf("ch %0d: detections after samples%s", channel, line));
    foreach (sent[channel][j]) begin
      found = 0;
      foreach (detections[channel][k]) if (in_preamble(detections[channel][k], sent[channel][j])) found++;
      if (found != 1) begin
        tb_log::error($sformatf("ch %0d: %0d detections in the preamble of burst %0d (%0d to %0d)", channel, found,
                                sent[channel][j].id, sent[channel][j].preamble_start(),
                                sent[channel][j].preamble_start() + 4 * PreambleSymbols));
      end
    end
    foreach (detections[channel][k]) begin
      found = 0;
      owner = -1;
      foreach (sent[channel][j]) begin
        if (in_preamble(detections[channel][k], sent[channel][j])) found = 1;
        if (detections[channel][k] >= sent[channel][j].first_index && detections[channel][k] <= sent[channel][j].last_sample_index) begin
          owner = sent[channel][j].id;
        end
      end
      if (!found) tb_log::error($sformatf("ch %0d: detection after sample %0d lies in no preamble (burst %0d)", channel,
                                          detections[channel][k], owner));
    end
  endfunction

  task check_counters(int channel);
    bit [31:0] value;
    env.regs.read_channel(channel, tb_register_bfm::ChOk, value);
    if (value != Pairs) tb_log::error($sformatf("ch %0d: CH_OK %0d, expected %0d", channel, value, Pairs));
    env.regs.read_channel(channel, tb_register_bfm::ChHdrFail, value);
    if (value != Pairs) tb_log::error($sformatf("ch %0d: CH_HDR_FAIL %0d, expected %0d", channel, value, Pairs));
    env.regs.read_channel(channel, tb_register_bfm::ChPeakFail, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_PEAK_FAIL %0d", channel, value));
    env.regs.read_channel(channel, tb_register_bfm::ChUwMiss, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_UW_MISS %0d", channel, value));
  endtask

  // A hdr_fail burst with an alternating payload, then a good burst after 8 guard symbols, both
  // at +0.125 or -0.125 of the symbol rate. Even channels start noise-free, odd ones at 10 dB,
  // and the noise alternates pair by pair.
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
      load.setup(s, threshold);
    end

    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    for (int s = 0; s < active; s++) begin
      foreach (sent[s][k]) void'(load.post(sent[s][k]));
      load.post_noise(s, 192, load.sigma_of(sent[s][$]), $urandom);
    end
    watch();
    env.wait_done();
    watching = 0;
    wait (stopped);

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
