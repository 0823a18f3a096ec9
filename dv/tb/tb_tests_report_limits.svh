// Report fields of hdr_fail bursts and of late detections at low Es/N0

class tb_report_limits extends tb_late_tests;

  localparam int HdrFailBins = 32;
  localparam int LowestQdb = 16;
  localparam int TopQdb = 80;

  // Levels in 0.25 dB, -1 for noise-free
  int hdr_levels[5] = '{24, 40, 56, 80, -1};
  int count;
  bit all_hdr_fail;
  int rotation_file;

  function new(tb_env env);
    super.new(env);
    outcomes.strict_level = 0;
  endfunction

  static task start(tb_env env, string name);
    tb_report_limits test = new(env);
    if (name == "esn0_hdr_fail") test.esn0_hdr_fail();
    else test.rotation_late_6db();
  endtask

  // After a hdr_fail burst the groups of four restart at the cursor, which follows the tracked
  // timing, so the bench leaves their phase open (-1) and per.py takes it from the receiver's run
  // of the burst before
  virtual function longint search_resume(tb_burst b, longint resume);
    return all_hdr_fail ? -1 : b.last_sample_index + 1;
  endfunction

  // The largest interleave depth and the rotation sent, for per.py
  virtual function string dump_extra(tb_burst b);
    return $sformatf(" %0d %0d", env.max_depth, b.uw_rotation);
  endfunction

  // Amplitudes stay low enough that the amplitude plus four noise deviations fits 12 bits at 5 dB
  function void setup(int even_bins, int odd_bins);
    int rates[4] = '{64000, 512000, 128000, 256000};
    active = env.channels < 8 ? env.channels : 8;
    for (int s = 0; s < active; s++) begin
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], rates[s%4], $urandom_range(3, 0), s % 2 == 0 ? even_bins : odd_bins);
      amplitude_low[s] = $urandom_range(540, 160);
    end
  endfunction

  function void add(tb_burst b, int slot, int offset, int quarter);
    quarter_of[b.id] = quarter;
    offset_of[b.id] = offset;
    slot_of[b.id] = slot;
    env.plan_burst(b, channel_of[slot]);
    bursts[slot].push_back(b);
  endfunction

  // Level, kind of window and sign of the offset turn over at different rates, so that a short
  // run has every level in both kinds of window. The long lead lets the chain of links on the
  // failed payload die out before the next window opens.
  function void plan_hdr_fail();
    tb_burst b;
    int slot;
    int level_qdb;
    bit late;
    setup(HdrFailBins, HdrFailBins);
    for (int k = 0; k < count; k++) begin
      slot = k % active;
      level_qdb = hdr_levels[k%5];
      late = (k / 5) % 2;
      b = env.new_burst(channel_of[slot]);
      if (!b.randomize() with {
            depth == 1;
            kprime inside {[1 : 20]};
            noise_free == (level_qdb < 0);
            amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      if (level_qdb >= 0) b.esn0_qdb = level_qdb;
      b.freq_micro = ((k / 10) % 2 == 0 ? 1 : -1) * $urandom_range(180000, 0);
      b.header_fault = HeaderBadCrc;
      b.carrier_before_filter = 1;
      b.lead_symbols = $urandom_range(300, 200);
      add(b, slot, late ? $urandom_range(100, 30) : $urandom_range(16, 0), (k + k / active) % 4);
    end
  endfunction

  // Rate 1/2 at 6 dB, a quarter of the bursts at 5 dB. Each channel alternates a window 25 to 104
  // symbols into the preamble with one 105 to 119 symbols in and turns the rotation every second
  // burst, so both kinds of window see all four rotations. One offset in eight sits on the edge of
  // the channel's range of 16 or 32 bins.
  function void plan_rotation();
    tb_burst b;
    int slot;
    int round;
    int limit;
    setup(16, 32);
    for (int k = 0; k < count; k++) begin
      slot = k % active;
      round = k / active;
      b = env.new_burst(channel_of[slot]);
      if (!b.randomize() with {
            rate == 0;
            depth == 1;
            kprime inside {[1 : 16]};
            noise_free == 0;
            amplitude inside {[amplitude_low[slot] : amplitude_low[slot] + amplitude_low[slot] / 8]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.esn0_qdb = (k / 3) % 4 == 3 ? 20 : 24;
      limit = b.freq_limit_micro;
      b.freq_micro = ($urandom_range(1, 0) ? 1 : -1) * ($urandom_range(7, 0) == 0 ? limit : $urandom_range(limit, 0));
      b.uw_rotation = (round / 2 + slot) % 4;
      add(b, slot, round % 2 == 0 ? $urandom_range(104, 25) : $urandom_range(119, 105), (k + round) % 4);
    end
  endfunction

  task run_planned();
    for (int s = 0; s < active; s++) begin
      thresholds[s] = env.threshold(channel_of[s]);
      env.regs.sw_threshold(channel_of[s], thresholds[s]);
      env.regs.sw_chan_cfg(channel_of[s], env.sym_rate[channel_of[s]], env.uw_select[channel_of[s]],
                           env.acq_bins[channel_of[s]] / 128.0);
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

  function string level_name(tb_burst b);
    return b.noise_free ? "noise-free" : $sformatf("%0.2f dB", b.esn0_db());
  endfunction

  function string describe_case(tb_burst b);
    return $sformatf("burst %0d ch %0d window %0d symbols f %0d ppm timing %0d/1024 rate %0d rs %0d k' %0d r %0d %s",
                     b.id, b.channel, offset_of[b.id], b.freq_micro, b.timing_step, b.rate, b.rs_code, b.kprime,
                     b.uw_rotation, level_name(b));
  endfunction

  function bit esn0_within(tb_burst b, real esn0);
    if (b.noise_free || b.esn0_db() > 20.0) return esn0 >= 18.0;
    return esn0 <= b.esn0_db() + 1.5 && esn0 >= b.esn0_db() - 1.5;
  endfunction

  // The scoreboard holds every report to the Interface's limits. The readings are listed here,
  // then summed by level and kind of window.
  task esn0_hdr_fail();
    string kinds[2] = '{"on-time", "late"};
    string verdict;
    tb_burst b;
    tb_report r;
    real error;
    real sum[5][2];
    real squares[5][2];
    real lowest[5][2];
    real highest[5][2];
    int reports[5][2];
    int misses[5][2];
    real total_sum = 0.0;
    real total_squares = 0.0;
    int total_errors = 0;
    int total_misses = 0;
    int level;
    bit late;

    count = 128;
    void'($value$plusargs("bursts=%d", count));
    all_hdr_fail = 1;
    outcomes.check_rotation = 1;
    outcomes.check_latency = 0;
    outcomes.wanted_outcome = OutcomeHdrFail;
    plan_hdr_fail();
    run_planned();

    foreach (reports[l]) foreach (reports[l][w]) begin
      sum[l][w] = 0.0;
      squares[l][w] = 0.0;
      lowest[l][w] = 1e9;
      highest[l][w] = -1e9;
      reports[l][w] = 0;
      misses[l][w] = 0;
    end
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        r = outcomes.expect_of[b.id].received;
        if (r == null) begin
          $display("ESN0 HDR FAIL %s: no report", describe_case(b));
          continue;
        end
        level = 4;
        foreach (hdr_levels[l]) if (!b.noise_free && hdr_levels[l] == int'(b.esn0_qdb)) level = l;
        late = offset_of[b.id] > 24;
        reports[level][late]++;
        if (!esn0_within(b, r.esn0_qdb() / 4.0)) begin
          misses[level][late]++;
          total_misses++;
        end
        error = b.noise_free ? 0.0 : r.esn0_qdb() / 4.0 - b.esn0_db();
        sum[level][late] += error;
        squares[level][late] += error ** 2;
        if (error < lowest[level][late]) lowest[level][late] = error;
        if (error > highest[level][late]) highest[level][late] = error;
        if (!b.noise_free) begin
          total_sum += error;
          total_squares += error ** 2;
          total_errors++;
        end
        verdict = esn0_within(b, r.esn0_qdb() / 4.0) ? "within the limit" : "outside the limit";
        $display("ESN0 HDR FAIL %s: status %0d, sent %s, read %0.2f dB, %s", describe_case(b), r.status(),
                 level_name(b), r.esn0_qdb() / 4.0, verdict);
      end
    end

    foreach (reports[l]) foreach (reports[l][w]) begin
      if (reports[l][w] == 0) continue;
      if (hdr_levels[l] < 0) begin
        $display("ESN0 HDR FAIL noise-free, %s windows: %0d reports, %0d below 18 dB", kinds[w], reports[l][w],
                 misses[l][w]);
        continue;
      end
      $display("ESN0 HDR FAIL %0.2f dB, %s windows: %0d reports, %0d outside, read minus sent mean %0.2f dB, deviation %0.2f dB, from %0.2f to %0.2f dB",
               hdr_levels[l] / 4.0, kinds[w], reports[l][w], misses[l][w], sum[l][w] / reports[l][w],
               deviation(sum[l][w], squares[l][w], reports[l][w]), lowest[l][w], highest[l][w]);
    end
    $display("ESN0 HDR FAIL: %0d of %0d readings outside the limit, read minus sent at 6 to 20 dB mean %0.2f dB, deviation %0.2f dB",
             total_misses, outcomes.bursts, total_errors == 0 ? 0.0 : total_sum / total_errors,
             deviation(total_sum, total_squares, total_errors));
  endtask

  static function real deviation(real sum, real squares, int n);
    real variance;
    if (n < 2) return 0.0;
    variance = (squares - sum ** 2 / n) / (n - 1);
    return variance > 0.0 ? $sqrt(variance) : 0.0;
  endfunction

  // The scoreboard holds every report to the rotation sent and to every other check. The
  // rotations are counted here by kind of window and written out for per.py.
  task rotation_late_6db();
    string spans[2] = '{"25 to 104", "105 to 119"};
    tb_burst b;
    tb_report r;
    int sent[2][4];
    int reported[2][4];
    int turned[2][4];
    real esn0_sum[2];
    int late;
    int total;

    count = 256;
    void'($value$plusargs("bursts=%d", count));
    outcomes.check_rotation = 1;
    plan_rotation();
    run_planned();

    rotation_file = $fopen("rotations.txt", "w");
    foreach (sent[w]) foreach (sent[w][q]) begin
      sent[w][q] = 0;
      reported[w][q] = 0;
      turned[w][q] = 0;
    end
    foreach (esn0_sum[w]) esn0_sum[w] = 0.0;
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        b = bursts[s][k];
        late = offset_of[b.id] >= 105;
        sent[late][b.uw_rotation]++;
        r = outcomes.expect_of[b.id].received;
        $fdisplay(rotation_file, "%0d %0d %0d %0d", b.id, b.uw_rotation, r == null ? -1 : r.rotation(),
                  r == null ? -1 : r.status());
        if (r == null) continue;
        reported[late][b.uw_rotation]++;
        esn0_sum[late] += r.esn0_qdb() / 4.0 - b.esn0_db();
        if (r.rotation() == b.uw_rotation) continue;
        turned[late][b.uw_rotation]++;
        $display("ROTATION LATE CASE %s: read r = %0d, status %0d", describe_case(b), r.rotation(), r.status());
      end
    end
    $fclose(rotation_file);

    for (int w = 0; w < 2; w++) begin
      for (int q = 0; q < 4; q++) begin
        $display("ROTATION LATE windows %s symbols in, r = %0d: %0d sent, %0d reported, %0d read another rotation",
                 spans[w], q, sent[w][q], reported[w][q], turned[w][q]);
      end
    end
    for (int w = 0; w < 2; w++) begin
      total = 0;
      for (int q = 0; q < 4; q++) total += reported[w][q];
      $display("ROTATION LATE windows %s symbols in: Es/N0 read minus sent mean %0.2f dB over %0d reports",
               spans[w], total == 0 ? 0.0 : esn0_sum[w] / total, total);
    end
  endtask

endclass
