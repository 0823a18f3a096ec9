// Hold-off through a failed burst's payload, and windows replaced by ARM with CANCEL

  // Stages a window and writes ARM with CANCEL, which firmware has no single call for
  task replace_window(int channel, longint open_at, int unsigned len_sym);
    env.regs.write_channel(channel, tb_register_bfm::ChWinOpenLo, open_at[31:0]);
    env.regs.write_channel(channel, tb_register_bfm::ChWinOpenHi, {16'd0, open_at[47:32]});
    env.regs.write_channel(channel, tb_register_bfm::ChWinLen, len_sym);
    env.regs.write_channel(channel, tb_register_bfm::ChWinCmd, 32'h3);
  endtask

  // Every queued sample accepted and processed, so the cursor equals the accepted count
  task settle(int channel, output longint cursor);
    while (env.driver.accepted[channel] < env.driver.queued[channel]) @(negedge env.vif.clk);
    repeat (400) @(negedge env.vif.clk);
    cursor = env.driver.accepted[channel];
  endtask

  task check_windows(int channel, int unsigned discards, int unsigned detects, bit flagged, string what);
    bit [31:0] value;
    env.regs.read_channel(channel, tb_register_bfm::ChWinDiscard, value);
    if (value != discards) tb_log::error($sformatf("%s: CH_WIN_DISCARD %0d, expected %0d", what, value, discards));
    env.regs.read_ok(tb_register_bfm::RegIrqStatus, value);
    if (value[1] != flagged) tb_log::error($sformatf("%s: IRQ_STATUS %08h, WINDOW expected %0d", what, value, flagged));
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 0) tb_log::error($sformatf("%s: CH_STATUS %08h, both window sets expected empty", what, value));
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, value);
    if (value != detects) tb_log::error($sformatf("%s: CH_DETECT %0d, expected %0d", what, value, detects));
    tb_log::note($sformatf("%s: checked", what));
  endtask

  // A window made active by ARM with CANCEL whose close is at or behind the cursor is discarded,
  // counted and flagged, whatever the cancelled window was doing
  task window_cancel_closed();
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst b[7];
    tb_burst list[$];
    longint cursor;
    longint payload;
    int unsigned discards = 0;
    int unsigned detects = 0;
    env.random_channel(channel);
    foreach (b[k]) begin
      b[k] = load.draw(channel, level, 24, 1, 40, 1);
      list.push_back(b[k]);
    end
    load.setup(channel, load.threshold_for(channel, list), 0);
    load.post_zeros(channel, 64);
    settle(channel, cursor);

    // Scheduled window open while searching, replaced by one that closes at the cursor
    env.regs.sw_window(channel, cursor, 2000);
    load.post_zeros(channel, 32);
    settle(channel, cursor);
    env.regs.sw_irq_clear(IrqWindow);
    replace_window(channel, cursor - 8, 2);
    load.post_zeros(channel, 16);
    void'(load.post(b[0], 0));
    env.send_gap(channel, 48);
    env.wait_done();
    discards++;
    check_windows(channel, discards, detects, 1, "scheduled window replaced, close at the cursor");

    // Free-running window replaced by one that closed 200 samples ago
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    load.post_zeros(channel, 32);
    settle(channel, cursor);
    env.regs.sw_irq_clear(IrqWindow);
    replace_window(channel, cursor - 400, 50);
    void'(load.post(b[1], 0));
    env.send_gap(channel, 48);
    env.wait_done();
    discards++;
    check_windows(channel, discards, detects, 1, "free-running window replaced, close behind the cursor");

    // One sample past the cursor the new window is open for that sample, so no discard
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    load.post_zeros(channel, 32);
    settle(channel, cursor);
    env.regs.sw_irq_clear(IrqWindow);
    replace_window(channel, cursor - 3, 1);
    load.post_zeros(channel, 16);
    settle(channel, cursor);
    check_windows(channel, discards, detects, 0, "free-running window replaced, close one sample past the cursor");

    // Replaced while a burst is tracked, by a window that closed before the burst began
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    void'(load.post(b[2]));
    void'(load.post(b[3], 0));
    env.send_gap(channel, 48);
    payload = b[2].first_index + 4 * (b[2].lead_symbols + tb_tests_load::HeaderEndSymbols) + 40;
    load.wait_accepted(channel, payload);
    env.regs.sw_irq_clear(IrqWindow);
    replace_window(channel, b[2].first_index, 8);
    env.wait_done();
    discards++;
    detects++;
    check_windows(channel, discards, detects, 1, "replaced while tracking, close before the burst");

    // Replaced while a burst is tracked, by a window that closes before the burst ends
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    void'(load.post(b[4]));
    void'(load.post(b[5], 0));
    env.send_gap(channel, 48);
    payload = b[4].first_index + 4 * (b[4].lead_symbols + tb_tests_load::HeaderEndSymbols) + 40;
    load.wait_accepted(channel, payload);
    env.regs.sw_irq_clear(IrqWindow);
    cursor = env.driver.accepted[channel];
    replace_window(channel, cursor + 40, 40);
    if (b[4].last_sample_index < cursor + 400) tb_log::error("the tracked burst ends too early for its window");
    env.wait_done();
    discards++;
    detects++;
    check_windows(channel, discards, detects, 1, "replaced while tracking, close inside the burst");

    // A closed next window queued behind the replacing one, then a later window catches a burst
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    load.post_zeros(channel, 32);
    settle(channel, cursor);
    env.regs.sw_irq_clear(IrqWindow);
    replace_window(channel, cursor - 80, 10);
    env.regs.sw_window(channel, cursor - 800, 100);
    load.post_zeros(channel, 16);
    settle(channel, cursor);
    discards += 2;
    check_windows(channel, discards, detects, 1, "closed next window behind the replacing one");

    env.regs.sw_window(channel, env.driver.queued[channel], b[6].lead_symbols + 40);
    void'(load.post(b[6]));
    env.send_gap(channel, 48);
    env.wait_done();
    detects++;
    check_windows(channel, discards, detects, 1, "burst in a later window");
  endtask

  // Hold-off after a failed burst

  function tb_burst long_burst(int channel, int level, bit quiet);
    tb_burst b = env.new_burst(channel);
    if (!b.randomize() with {
          rate == 0;
          rs_code == 0;
          depth == 2;
          kprime inside {[100 : 120]};
          noise_free == quiet;
          esn0_qdb == 40;
          amplitude inside {[level : level + level / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(channel);
    b.sym_rate = env.sym_rate[channel];
    b.uw_select = 2'(env.uw_select[channel]);
    b.alternate_payload();
    return b;
  endfunction

  // Exactly one detection in each burst's preamble, polled as the samples arrive
  function void check_detections(tb_burst bursts[$], string what);
    if (load.detections.size() != bursts.size()) begin
      tb_log::error($sformatf("%s: %0d detections seen, expected %0d", what, load.detections.size(), bursts.size()));
    end
    foreach (load.detections[k]) begin
      if (k >= bursts.size()) break;
      if (load.detections[k] < bursts[k].preamble_start() ||
          load.detections[k] > bursts[k].preamble_start() + 4 * PreambleSymbols) begin
        tb_log::error($sformatf("%s: detection %0d after sample %0d, outside the preamble of burst %0d at %0d",
                                what, k, load.detections[k], bursts[k].id, bursts[k].preamble_start()));
      end
    end
  endfunction

  task check_outcomes(int channel, int unsigned hdr_fails, int unsigned truncations, int unsigned peak_fails,
                      string what);
    bit [31:0] value;
    env.regs.read_channel(channel, tb_register_bfm::ChPeakFail, value);
    if (value != peak_fails) tb_log::error($sformatf("%s: CH_PEAK_FAIL %0d, expected %0d", what, value, peak_fails));
    env.regs.read_channel(channel, tb_register_bfm::ChUwMiss, value);
    if (value != 0) tb_log::error($sformatf("%s: CH_UW_MISS %0d", what, value));
    env.regs.read_channel(channel, tb_register_bfm::ChHdrFail, value);
    if (value != hdr_fails) tb_log::error($sformatf("%s: CH_HDR_FAIL %0d, expected %0d", what, value, hdr_fails));
    env.regs.read_channel(channel, tb_register_bfm::ChTruncated, value);
    if (value != truncations) tb_log::error($sformatf("%s: CH_TRUNCATED %0d, expected %0d", what, value, truncations));
  endtask

  // A long burst with a bad header CRC, then a good burst after guard symbols. Its length is
  // unknown, so the links after it fail on the payload until one finds the good burst. With low
  // set, the threshold is 1.75 times the noise power.
  task holdoff_header(bit quiet, bit low, int guard, int level, string what);
    int channel = pick_channel();
    tb_burst failed;
    tb_burst good;
    tb_burst list[$];
    int unsigned threshold;
    real noise;
    string verdict;
    longint good_point;
    int links;
    bit [31:0] detects;
    env.random_channel(channel);
    failed = long_burst(channel, level, quiet);
    failed.header_fault = HeaderBadCrc;
    failed.guard_symbols = guard;
    good = load.draw(channel, level, 32, 2, 40, quiet);
    good.lead_symbols = 0;
    list = '{failed, good};
    noise = 2.0 * load.sigma_of(failed) ** 2;
    threshold = low ? int'(1.75 * noise) : load.threshold_for(channel, list);
    if (!low && threshold <= 2.0 * noise) tb_log::error($sformatf("%s: threshold %0d not above 2N", what, threshold));
    tb_log::note($sformatf("%s: channel %0d, amplitude %0d, threshold %0d, noise power %0.0f", what, channel,
                           failed.amplitude, threshold, noise));

    load.setup(channel, threshold);
    load.watch_detections(channel);
    void'(load.post(failed));
    void'(load.post(good));
    load.post_noise(channel, 192, load.sigma_of(good), $urandom);
    env.wait_done();
    load.stop_watching(what);

    // Chain from the failed preamble to the good one
    verdict = tb_review_holdoff::chain_verdict(load.detections, 0, failed, good, good_point, links);
    tb_log::note($sformatf("%s: %0d failed links, good burst detected %0d samples from its preamble", what, links,
                           good_point - good.preamble_start()));
    if (verdict != "") tb_log::error({what, verdict}, {"chain ", what});

    // Every detection but the two bursts' own fails its peak test
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, detects);
    if (detects != links + 2) tb_log::error($sformatf("%s: CH_DETECT %0d, expected %0d", what, detects, links + 2));
    check_outcomes(channel, 1, 0, links, what);
  endtask

  // A short burst whose report is held, so that the long burst behind it overflows the ring in
  // its payload and ends truncated, then a good burst at minimum guard
  task holdoff_drop(bit quiet, string what);
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst first;
    tb_burst victim;
    tb_burst good;
    tb_burst list[$];
    longint victim_end;
    int unsigned threshold;
    env.random_channel(channel);
    first = load.draw(channel, level, 16, 1, 40, quiet);
    first.guard_symbols = 8;
    victim = long_burst(channel, level, quiet);
    victim.lead_symbols = 0;
    victim.guard_symbols = 8;
    good = load.draw(channel, level, 32, 2, 40, quiet);
    good.lead_symbols = 0;
    list = '{first, victim, good};

    threshold = load.threshold_for(channel, list);
    env.scoreboard.check_latency = 0;
    env.monitor.ready_percent = 0;
    load.setup(channel, threshold);
    tb_log::note($sformatf("%s: channel %0d, amplitude %0d, threshold %0d", what, channel, victim.amplitude, threshold));
    load.watch_detections(channel);
    void'(load.post(first));
    void'(load.post(victim, 0));
    env.scoreboard.expect_report(load.truncated_of(victim, 1));
    void'(load.post(good));
    load.post_noise(channel, 192, load.sigma_of(good), $urandom);
    victim_end = victim.first_index + victim.segment_samples;
    while (load.dropped_seen == 0 && env.driver.accepted[channel] < victim_end) @(negedge env.vif.clk);
    if (load.dropped_seen == 0) tb_log::error($sformatf("%s: no sample dropped while the output was held", what));
    if (victim.last_sample_index - load.first_drop < 4 * 1000) begin
      tb_log::error($sformatf("%s: first drop at %0d leaves too little of the burst, which ends at %0d", what,
                              load.first_drop, victim.last_sample_index));
    end
    env.monitor.ready_percent = 100;
    env.wait_done();
    load.stop_watching(what);
    check_detections(list, what);
    check_outcomes(channel, 0, 1, 0, what);
  endtask

  // The header cases take both ends of the amplitude range
  task holdoff_payload();
    holdoff_header(1, 0, 8, 300, "hdr_fail, noise-free, low amplitude");
    load.restart();
    holdoff_header(1, 0, 8, 850, "hdr_fail, noise-free, high amplitude");
    load.restart();
    holdoff_header(0, 0, 8, 300, "hdr_fail, 10 dB, low amplitude");
    load.restart();
    holdoff_header(0, 0, 8, 700, "hdr_fail, 10 dB, high amplitude");
    load.restart();
    holdoff_drop(1, "ring overflow, noise-free");
    load.restart();
    holdoff_drop(0, "ring overflow, 10 dB");
    load.restart();
    holdoff_header(0, 1, 96, amplitude_level(), "hdr_fail, 10 dB, threshold below 2N");
  endtask
