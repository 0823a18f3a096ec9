// Good bursts behind a hdr_fail burst whose payload is a carrier to its end, on another carrier

class tb_carrier_handover extends tb_chain_tests;

  localparam int AcqBins = 16;
  localparam int CaseFields = 28;
  localparam int Deadline = 60000;
  localparam int PlacementSymbols = 16;

  // Cases as the file gives them, in file order, whether this run takes them or not, so that a
  // case gets the same bursts, data and noise in the short and the full form
  int level_of[$];
  int uw_of[$];
  bit short_of[$];
  int threshold_of[$];
  real difference_of[$];
  real planned_of[$];
  tb_burst earlier_of[$];
  tb_burst burst_of[$];
  int cases;

  // Cases this run takes, by channel in the order they run
  int queue_of[Slots][$];
  int case_of[int];
  bit started[Slots];

  function new(tb_env env, string name);
    super.new(env, name);
    env.cycle_limit = 200000000;

    // A good header that begins with zero bits (rate 1/2, RS(255,223) and k' below 16 give
    // eight) codes to a constant run, so a held search can see its last carrier block there
    carrier_reach = PreambleSymbols + UwSymbols + HeaderSymbols + BlockSymbols;
  endfunction

  static task start(tb_env env, string name);
    tb_carrier_handover test = new(env, name);
    test.run();
  endtask

  // Case file

  function void read_cases();
    string folder;
    string text;
    string data;
    int file;
    int index;
    int level;
    int uw;
    int in_short;
    int threshold;
    int a_lead, a_timing, a_amplitude, a_freq, a_phase, a_rate, a_rs, a_kprime, a_depth, a_spare, a_crc_bit;
    int b_timing, b_amplitude, b_freq, b_phase, b_rate, b_rs, b_kprime, b_depth, b_spare;
    real difference;
    real planned;
    tb_burst a;
    tb_burst b;
    if (!$value$plusargs("cases=%s", folder)) env.fail_now("no +cases folder given");
    file = $fopen({folder, "/", name, ".txt"}, "r");
    if (file == 0) env.fail_now({"cannot open ", folder, "/", name, ".txt"});
    while ($fgets(text, file)) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %f %f", index,
                  level, uw, in_short, threshold, a_lead, a_timing, a_amplitude, a_freq, a_phase, a_rate, a_rs,
                  a_kprime, a_depth, a_spare, a_crc_bit, b_timing, b_amplitude, b_freq, b_phase, b_rate, b_rs,
                  b_kprime, b_depth, b_spare, data, difference, planned) != CaseFields || index != cases) begin
        env.fail_now($sformatf("case file line unreadable: %s", text));
      end

      // The failed burst, its payload all 0x00
      a = env.new_burst(0);
      a.rate = a_rate;
      a.rs_code = 1'(a_rs);
      a.kprime = a_kprime;
      a.depth = a_depth;
      a.fill_payload();
      foreach (a.data[c]) foreach (a.data[c][j]) a.data[c][j] = 0;
      a.spare = 17'(a_spare);
      a.header_fault = HeaderBadCrc;
      a.noise_seed = 8 * $urandom_range(1 << 24, 0) + a_crc_bit;
      a.lead_symbols = a_lead;
      a.timing_step = a_timing;
      a.guard_symbols = GuardSymbols;
      a.amplitude = a_amplitude;
      a.freq_micro = a_freq;
      a.phase_mdeg = a_phase;
      a.noise_free = level < 0;
      if (level >= 0) a.esn0_qdb = level;

      // The good burst with the file's data
      b = env.new_burst(0);
      b.rate = b_rate;
      b.rs_code = 1'(b_rs);
      b.kprime = b_kprime;
      b.depth = b_depth;
      b.fill_payload();
      if (data.len() != 2 * b_depth * b_kprime) env.fail_now($sformatf("case %0d: %0d data digits", index, data.len()));
      foreach (b.data[c]) foreach (b.data[c][j]) b.data[c][j] = data.substr(2 * (c * b_kprime + j), 2 * (c * b_kprime + j) + 1).atohex();
      b.spare = 17'(b_spare);
      b.noise_seed = $urandom;
      b.lead_symbols = 0;
      b.timing_step = b_timing;
      b.guard_symbols = GuardSymbols;
      b.amplitude = b_amplitude;
      b.freq_micro = b_freq;
      b.phase_mdeg = b_phase;
      b.noise_free = level < 0;
      if (level >= 0) b.esn0_qdb = level;

      level_of.push_back(level);
      uw_of.push_back(uw);
      short_of.push_back(in_short != 0);
      threshold_of.push_back(threshold);
      difference_of.push_back(difference);
      planned_of.push_back(planned);
      earlier_of.push_back(a);
      burst_of.push_back(b);
      cases++;
    end
    $fclose(file);
    if (cases == 0) env.fail_now("the case file holds no case");
  endfunction

  // Rounds

  // The channel is idle with every earlier sample taken, so search begins at the case's first
  // sample in a free-running window and the groups of four start there
  task start_case(int s, int k);
    int rates[4] = '{64000, 512000, 128000, 256000};
    tb_burst f = earlier_of[k];
    tb_burst g = burst_of[k];
    tb_expect e;
    longint base;
    env.set_channel(s, rates[s%4], uw_of[k], AcqBins);
    f.channel = 5'(s);
    g.channel = 5'(s);
    f.sym_rate = env.sym_rate[s];
    g.sym_rate = env.sym_rate[s];
    f.uw_select = 2'(uw_of[k]);
    g.uw_select = 2'(uw_of[k]);
    if (!started[s]) stream_base[s] = env.driver.queued[s];
    started[s] = 1;
    base = stream_base[s] + stream[s].size();
    if (base != env.driver.queued[s]) env.fail_now($sformatf("ch %0d: stream out of step", s));
    thresholds[s] = threshold_of[k];
    load.setup(s, threshold_of[k], 1);
    search_start[g.id] = base;
    case_of[g.id] = k;
    pair(s, f, g, $sformatf("case %0d, %s, %s%0.1f bins", k, level_of[k] < 0 ? "noise-free" : $sformatf("%0.2f dB", level_of[k] / 4.0),
                            difference_of[k] < 0.0 ? "" : "+", difference_of[k]));

    // The hdr_fail report's Es/N0 comes from the header alone and is not held to the limit
    render(s, f);
    run_end_symbol[f.id] = f.payload_symbols;
    e = tb_model::predict(f);
    e.check_esn0 = 0;
    env.scoreboard.expect_report(e);
    render(s, g);
    e = tb_model::predict(g);
    e.rotation = 0;
    env.scoreboard.expect_report(e);
    board.outcomes.expect_burst(g);
    gap(s, 4 * TailSymbols, load.sigma_of(g));
    dump(s, g);
    push_rest(s);
    launched[s] = good[s].size();
  endtask

  // A good burst without its report by the deadline is lost, and every channel is then made idle
  // with its windows cancelled for the next round
  task finish_round();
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

  // The link that passes on the payload is the last detection before the good preamble. It
  // must have tracked past the last UW candidate when that preamble begins, or the case does not
  // test the hold.
  function void check_placement(int s, int n);
    tb_burst f = failed[s][n];
    tb_burst g = good[s][n];
    int k = case_of[g.id];
    real preamble = g.preamble_start() + (g.timing_step + 0.5) / 1024.0;
    longint link = -1;
    real symbol;
    foreach (detections[s][m]) begin
      if (detections[s][m] > f.preamble_start() + 4 * tb_tests_load::UwEndSymbols && detections[s][m] < preamble) begin
        link = detections[s][m];
      end
    end
    symbol = (preamble - link - LinkSamples - 2) / 4.0;
    $display("HANDOVER %s case %0d ch %0d: failed payload of %0d symbols, link on it stamped at %0d, good preamble at its tracked symbol %0.1f (%0.1f planned), good burst rate %0d RS %0d k' %0d I %0d, %s",
             name, k, s, f.payload_symbols, link, symbol, planned_of[k], g.rate, g.rs_code, g.kprime, g.depth,
             board.lost.exists(g.id) ? "lost" : outcome_of(g));
    if (link < 0 || symbol < LimitSymbol + PlacementSymbols) begin
      tb_log::error($sformatf("case %0d: link on the payload at %0d leaves the good preamble at tracked symbol %0.1f", k, link, symbol),
                    $sformatf("placement case %0d", k));
    end
  endfunction

  task run();
    int count = 0;
    int lost = 0;
    int lost_moved = 0;
    int moved = 0;
    int taken;
    bit more;
    string names;
    read_cases();
    for (int k = 0; k < cases; k++) begin
      if ($test$plusargs("short") && !short_of[k]) continue;
      queue_of[k%active].push_back(k);
      count++;
    end
    if (count == 0) env.fail_now("no case is marked for this form");
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    taken = 0;
    do begin
      more = 0;
      for (int s = 0; s < active; s++) begin
        if (taken < queue_of[s].size()) start_case(s, queue_of[s][taken]);
        if (taken + 1 < queue_of[s].size()) more = 1;
      end
      serve();
      finish_round();
      taken++;
    end while (more);

    names = "";
    for (int s = 0; s < active; s++) begin
      foreach (good[s][n]) begin
        check_pair(s, n);
        check_placement(s, n);
        if (difference_of[case_of[good[s][n].id]] != 0.0) moved++;
        if (!board.lost.exists(good[s][n].id)) continue;
        lost++;
        names = {names, $sformatf(" %0d", case_of[good[s][n].id])};
        if (difference_of[case_of[good[s][n].id]] != 0.0) lost_moved++;
      end
      check_channel(s);
    end
    board.outcomes.close();
    $fclose(dump_file);
    $display("HANDOVER %s: %0d of %0d good bursts lost, %0d of %0d on another carrier and %0d of %0d on the same%s%s",
             name, lost, count, lost_moved, moved, lost - lost_moved, count - moved, lost > 0 ? ", cases" : "", names);
  endtask

endclass
