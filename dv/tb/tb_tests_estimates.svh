// Es/N0 and UW rotation of reports at wide offsets and after a late detection

// Single bursts in a free-running window with the carrier ahead of the receive filter, so the
// cross-rail leakage of an offset burst reaches the Es/N0 estimator as on air
class tb_esn0_offset;

  localparam int Bins = 32;
  localparam int Amplitude = 400;
  localparam int SymbolRate = 256000;

  // Offsets in 1e-6 of the symbol rate, levels in 0.25 dB with -1 for noise-free
  int offsets[6] = '{0, 50000, 100000, 150000, 200000, 240000};
  int levels[3] = '{40, 80, -1};
  int rounds = 2;
  int drawn = 24;

  tb_env env;
  int active;
  int channel_of[8];
  tb_expect expects[$];

  function new(tb_env env);
    this.env = env;
  endfunction

  static task start(tb_env env);
    tb_esn0_offset test = new(env);
    test.esn0_offset();
  endtask

  // Rate 1/2, RS(255,239), k' = 20, I = 1, after a gap of several hundred symbols
  function void add_burst(int slot, int level_qdb, int freq_micro);
    tb_burst b = env.new_burst(channel_of[slot]);
    if (!b.randomize() with {
          rate == 0;
          rs_code == 1;
          depth == 1;
          kprime == 20;
          noise_free == (level_qdb < 0);
          amplitude == Amplitude;
        }) begin
      env.fail_now("burst randomize failed");
    end
    if (level_qdb >= 0) b.esn0_qdb = level_qdb;
    b.freq_micro = freq_micro;
    b.lead_symbols = $urandom_range(300, 200);
    b.carrier_before_filter = 1;
    env.plan_burst(b, channel_of[slot]);
  endfunction

  // Every offset with both signs at each level, then offsets and levels drawn between 14 and 20 dB
  virtual function void plan();
    int slot = 0;
    int sign;
    for (int s = 0; s < active; s++) begin
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], SymbolRate, $urandom_range(3, 0), Bins);
    end
    for (int round = 0; round < rounds; round++) begin
      foreach (levels[l]) begin
        foreach (offsets[o]) begin
          for (int side = 0; side < 2; side++) begin
            sign = (side + round) % 2 == 0 ? 1 : -1;
            add_burst(slot, levels[l], sign * offsets[o]);
            slot = (slot + 1) % active;
          end
        end
      end
    end
    for (int k = 0; k < drawn; k++) begin
      sign = k % 2 == 0 ? 1 : -1;
      add_burst(slot, $urandom_range(80, 56), sign * $urandom_range(250000, 60000));
      slot = (slot + 1) % active;
    end
  endfunction

  function string level_name(tb_burst b);
    return b.noise_free ? "noise-free" : $sformatf("%0.2f dB", b.esn0_db());
  endfunction

  function bit esn0_within(tb_burst b, real esn0);
    if (b.noise_free || b.esn0_db() > 20.0) return esn0 >= 18.0;
    return esn0 <= b.esn0_db() + 1.5 && esn0 >= b.esn0_db() - 1.5;
  endfunction

  // One line per burst, so the readings can be tabulated by offset and level
  function void summarize();
    tb_burst b;
    tb_report r;
    string verdict;
    int misses = 0;
    foreach (expects[k]) begin
      b = expects[k].burst;
      r = expects[k].received;
      if (r == null) begin
        $display("ESN0 OFFSET burst %0d ch %0d f %0d ppm %s: no report", b.id, b.channel, b.freq_micro, level_name(b));
        continue;
      end
      verdict = "within the limit";
      if (!esn0_within(b, r.esn0_qdb() / 4.0)) begin
        verdict = "outside the limit";
        misses++;
      end
      $display("ESN0 OFFSET burst %0d ch %0d f %0d ppm %s: status %0d, read %0.2f dB, %s", b.id, b.channel,
               b.freq_micro, level_name(b), r.status(), r.esn0_qdb() / 4.0, verdict);
    end
    $display("ESN0 OFFSET: %0d of %0d readings outside the limit", misses, expects.size());
  endfunction

  task esn0_offset();
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("drawn=%d", drawn));
    run();
  endtask

  task run();
    real sigma;
    tb_burst b;
    active = env.channels < 8 ? env.channels : 8;
    plan();
    for (int s = 0; s < active; s++) env.configure(channel_of[s]);
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    for (int s = 0; s < active; s++) begin
      sigma = 0.0;
      while (env.plan[channel_of[s]].size() != 0) begin
        b = env.plan[channel_of[s]].pop_front();
        expects.push_back(env.send(b));
        sigma = b.noise_free ? 0.0 : b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
      end
      env.send_gap(channel_of[s], 48, sigma);
    end
    env.wait_done();
    summarize();
  endtask

endclass

// hdr_fail reports at 0.125 to 0.18 of the symbol rate, whose Es/N0 is read over the 46 header
// symbols alone
class tb_esn0_hdr_offset extends tb_esn0_offset;

  int bursts = 96;

  // A hdr_fail report's latency counts from the last sample its burst used, which the bench
  // does not know
  function new(tb_env env);
    super.new(env);
    env.scoreboard.check_latency = 0;
  endfunction

  static task start(tb_env env);
    tb_esn0_hdr_offset test = new(env);
    test.esn0_hdr_offset();
  endtask

  // Any inner rate and RS code, k' = 1 to 20, with the header's CRC byte broken
  function void add_failed(int slot, int level_qdb, int freq_micro);
    tb_burst b = env.new_burst(channel_of[slot]);
    if (!b.randomize() with {
          depth == 1;
          kprime inside {[1 : 20]};
          noise_free == 0;
          amplitude == Amplitude;
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.esn0_qdb = level_qdb;
    b.freq_micro = freq_micro;
    b.header_fault = HeaderBadCrc;
    b.lead_symbols = $urandom_range(300, 200);
    b.carrier_before_filter = 1;
    env.plan_burst(b, channel_of[slot]);
  endfunction

  // Levels from 14 to 20 dB, alternately positive and negative offsets
  virtual function void plan();
    int sign;
    for (int s = 0; s < active; s++) begin
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], SymbolRate, $urandom_range(3, 0), Bins);
    end
    for (int k = 0; k < bursts; k++) begin
      sign = (k + k / active) % 2 == 0 ? 1 : -1;
      add_failed(k % active, $urandom_range(80, 56), sign * $urandom_range(180000, 125000));
    end
  endfunction

  task esn0_hdr_offset();
    real error;
    real sum = 0.0;
    int reports = 0;
    void'($value$plusargs("bursts=%d", bursts));
    run();
    foreach (expects[k]) begin
      if (expects[k].received == null) continue;
      error = expects[k].received.esn0_qdb() / 4.0 - expects[k].burst.esn0_db();
      sum += error;
      reports++;
    end
    $display("ESN0 HDR OFFSET: %0d hdr_fail reports, mean reading %0.2f dB from the sent Es/N0", reports,
             reports == 0 ? 0.0 : sum / reports);
  endtask

endclass

// Late windows over short bursts or over the first UW chips, held to every report check
class tb_late_estimates extends tb_late_tests;

  int count;

  function new(tb_env env);
    super.new(env);
  endfunction

  static task start(tb_env env, string name);
    tb_late_estimates test = new(env);
    case (name)
      "late_rotation": test.late_rotation();
      "late_rotation_noise": test.late_rotation_noise();
      "esn0_short_offset": test.esn0_short_offset();
      default: test.late_esn0_short();
    endcase
  endtask

  function void setup_channels();
    int rates[4] = '{64000, 512000, 128000, 256000};
    for (int s = 0; s < active; s++) begin
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], rates[s%4], $urandom_range(3, 0), 16);
      amplitude_low[s] = $urandom_range(850, 160);
    end
  endfunction

  function tb_burst draw_short(int slot);
    tb_burst b = env.new_burst(channel_of[slot]);
    if (!b.randomize() with {
          depth == 1;
          kprime == 1;
          noise_free == 0;
          amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.esn0_qdb = 40;
    b.freq_micro = ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(80000, 50000);
    return b;
  endfunction

  // Any inner rate and RS code with the carrier ahead of the receive filter at 0.05 to 0.1 of the
  // symbol rate
  function tb_burst draw_short_offset(int slot);
    tb_burst b = draw_short(slot);
    b.freq_micro = ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(100000, 50000);
    b.carrier_before_filter = 1;
    return b;
  endfunction

  // Three bursts in four are sent with r = 0, the fourth with r = 1, 2 and 3 in turn
  function tb_burst draw_turned(int slot, int index);
    tb_burst b = env.new_burst(channel_of[slot]);
    if (!b.randomize() with {
          depth == 1;
          kprime inside {[1 : 16]};
          noise_free == 1;
          amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.freq_micro = ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(120000, 0);
    b.uw_rotation = index % 4 == 3 ? 1 + (index / 4) % 3 : 0;
    return b;
  endfunction

  function void plan_late(bit turned, int first, int last);
    tb_burst b;
    setup_channels();
    for (int k = 0; k < count; k++) begin
      b = turned ? draw_turned(k % active, k) : draw_short(k % active);
      quarter_of[b.id] = (k + k / active) % 4;
      offset_of[b.id] = $urandom_range(last, first);
      slot_of[b.id] = k % active;
      env.plan_burst(b, channel_of[k%active]);
      bursts[k%active].push_back(b);
    end
  endfunction

  // Rate 1/2 at 4.5 to 7 dB. Each channel alternates a window 25 to 104 symbols into the
  // preamble with one 105 to 119 symbols in, and turns the rotation once every two bursts, so both
  // kinds of window see every rotation.
  function void plan_noisy();
    tb_burst b;
    int slot;
    int round;
    setup_channels();
    for (int k = 0; k < count; k++) begin
      slot = k % active;
      round = k / active;
      b = env.new_burst(channel_of[slot]);
      if (!b.randomize() with {
            rate == 0;
            depth == 1;
            kprime inside {[1 : 8]};
            noise_free == 0;
            esn0_qdb inside {[18 : 28]};
            amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.freq_micro = ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(80000, 0);
      b.uw_rotation = (round / 2 + slot) % 4;
      quarter_of[b.id] = (k + round) % 4;
      offset_of[b.id] = round % 2 == 0 ? $urandom_range(104, 25) : $urandom_range(119, 105);
      slot_of[b.id] = slot;
      env.plan_burst(b, channel_of[slot]);
      bursts[slot].push_back(b);
    end
  endfunction

  // Each channel alternates a window at the preamble start, or up to 16 symbols into it, with
  // one 50 to 100 symbols in
  function void plan_short_offset();
    tb_burst b;
    int slot;
    int round;
    setup_channels();
    for (int k = 0; k < count; k++) begin
      slot = k % active;
      round = k / active;
      b = draw_short_offset(slot);
      quarter_of[b.id] = (k + round) % 4;
      offset_of[b.id] = (round + slot) % 2 == 0 ? $urandom_range(16, 0) : $urandom_range(100, 50);
      slot_of[b.id] = slot;
      env.plan_burst(b, channel_of[slot]);
      bursts[slot].push_back(b);
    end
  endfunction

  task run_late(bit turned, int first, int last);
    active = env.channels < 8 ? env.channels : 8;
    plan_late(turned, first, last);
    run_planned(turned);
  endtask

  task run_planned(bit turned);
    outcomes.check_rotation = turned;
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
    print_cases();
    check_discards();
    outcomes.payload_checked = outcomes.strict.payload_checked;
    outcomes.latency_checked = outcomes.strict.latency_checked;
    outcomes.worst_latency = outcomes.strict.worst_latency;
    env.require(outcomes.bursts == count, "burst count");
  endtask

  function string stimulus(tb_burst b);
    return $sformatf("burst %0d ch %0d window %0d symbols f %0d ppm timing %0d/1024 quarter %0d rate %0d rs %0d k' %0d %s",
                     b.id, b.channel, offset_of[b.id], b.freq_micro, b.timing_step, quarter_of[b.id], b.rate,
                     b.rs_code, b.kprime, b.noise_free ? "noise-free" : $sformatf("%0.2f dB", b.esn0_db()));
  endfunction

  // k' = 1 and I = 1 at 10 dB, windows opening 50 to 100 symbols into the preamble
  task late_esn0_short();
    tb_burst b;
    tb_report r;
    real esn0;
    real sum = 0.0;
    real lowest = 1e9;
    real highest = -1e9;
    int reports = 0;
    int misses = 0;
    count = 192;
    void'($value$plusargs("bursts=%d", count));
    run_late(0, 50, 100);
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        r = outcomes.expect_of[b.id].received;
        if (r == null) continue;
        esn0 = r.esn0_qdb() / 4.0;
        sum += esn0;
        reports++;
        if (esn0 < lowest) lowest = esn0;
        if (esn0 > highest) highest = esn0;
        if (esn0 < 8.5 || esn0 > 11.5) begin
          misses++;
          $display("LATE ESN0 CASE %s: read %0.2f dB", stimulus(b), esn0);
        end
      end
    end
    $display("LATE ESN0 SHORT 10.00 dB: %0d reports, mean %0.2f dB, from %0.2f to %0.2f dB, %0d outside 8.5 to 11.5 dB",
             reports, reports == 0 ? 0.0 : sum / reports, lowest, highest, misses);
  endtask

  // Short bursts at 10 dB with the carrier ahead of the receive filter. The strict scoreboard
  // holds every report to the Es/N0 limit, and the readings are summed here by window kind.
  task esn0_short_offset();
    tb_burst b;
    tb_report r;
    string kinds[2] = '{"0 to 16", "50 to 100"};
    real esn0;
    real sum[2];
    real lowest[2];
    int reports[2];
    int misses[2];
    int late;
    count = 192;
    void'($value$plusargs("bursts=%d", count));
    active = env.channels < 8 ? env.channels : 8;
    plan_short_offset();
    run_planned(0);
    foreach (lowest[w]) lowest[w] = 1e9;
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        r = outcomes.expect_of[b.id].received;
        if (r == null) continue;
        late = offset_of[b.id] >= 50;
        esn0 = r.esn0_qdb() / 4.0;
        sum[late] += esn0;
        reports[late]++;
        if (esn0 < lowest[late]) lowest[late] = esn0;
        if (esn0 >= 8.5 && esn0 <= 11.5) continue;
        misses[late]++;
        $display("ESN0 SHORT OFFSET CASE %s: read %0.2f dB", stimulus(b), esn0);
      end
    end
    for (int w = 0; w < 2; w++) begin
      $display("ESN0 SHORT OFFSET 10.00 dB, windows %s symbols in: %0d reports, mean %0.2f dB, lowest %0.2f dB, %0d outside 8.5 to 11.5 dB",
               kinds[w], reports[w], reports[w] == 0 ? 0.0 : sum[w] / reports[w], lowest[w], misses[w]);
    end
  endtask

  // Noise-free bursts with windows opening 105 to 119 symbols into the preamble
  task late_rotation();
    tb_burst b;
    tb_report r;
    int misses[4];
    int sent[4];
    count = 128;
    void'($value$plusargs("bursts=%d", count));
    run_late(1, 105, 119);
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        sent[b.uw_rotation]++;
        r = outcomes.expect_of[b.id].received;
        if (r == null || r.rotation() == b.uw_rotation) continue;
        misses[b.uw_rotation]++;
        $display("LATE ROTATION CASE %s: sent r = %0d, read r = %0d", stimulus(b), b.uw_rotation, r.rotation());
      end
    end
    for (int q = 0; q < 4; q++) begin
      $display("LATE ROTATION r = %0d: %0d of %0d bursts read another rotation", q, misses[q], sent[q]);
    end
  endtask

  // The noisy bursts fall below the strict level, so the rotation of every report that matches a
  // burst is checked here, whatever its status
  task late_rotation_noise();
    tb_burst b;
    tb_report r;
    string spans[2] = '{"25 to 104", "105 to 119"};
    int misses[2];
    int reported[2];
    int sent[2];
    int late;
    count = 192;
    void'($value$plusargs("bursts=%d", count));
    outcomes.check_latency = 0;
    active = env.channels < 8 ? env.channels : 8;
    plan_noisy();
    run_planned(1);
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        late = offset_of[b.id] >= 105;
        sent[late]++;
        r = outcomes.expect_of[b.id].received;
        if (r == null) continue;
        reported[late]++;
        if (r.rotation() == b.uw_rotation) continue;
        misses[late]++;
        tb_log::error($sformatf("%s: sent r = %0d, read r = %0d, status %0d", stimulus(b), b.uw_rotation,
                                r.rotation(), r.status()), $sformatf("rotation burst %0d", b.id));
      end
    end
    for (int w = 0; w < 2; w++) begin
      $display("LATE ROTATION NOISE windows %s symbols in: %0d of %0d bursts reported, %0d read another rotation",
               spans[w], reported[w], sent[w], misses[w]);
    end
  endtask

endclass
