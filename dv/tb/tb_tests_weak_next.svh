// Good bursts 6 to 12 dB weaker than a hdr_fail burst whose constant payload a link tracked

typedef enum int {
  WeakCarrier,
  WeakRunLink,
  WeakRunWindow
} weak_kind_e;

class tb_weak_next extends tb_chain_tests;

  localparam int AcqBins = 16;
  localparam int Deadline = 60000;
  localparam int BinMicro = 1000000 / 128;
  localparam int OffsetLimitMicro = 100000;
  localparam int ExtraGuardSymbols = 60;
  localparam int FirstPayloadSymbols = 300;
  localparam int LastPayloadSymbols = 1200;
  localparam int PayloadSlack = 16;
  localparam int RunBytes = 64;
  localparam int FftEndSymbols = LinkSamples / 4 + 1;

  weak_kind_e kind_of[int];
  int queue[Slots][$];

  function new(tb_env env, string name);
    super.new(env, name);
    env.cycle_limit = 200000000;

    // A good header that begins with zero bits codes to a constant run, so a held search can see
    // its last carrier block there
    carrier_reach = PreambleSymbols + UwSymbols + HeaderSymbols + BlockSymbols;
  endfunction

  static task start(tb_env env, string name);
    tb_weak_next test = new(env, name);
    test.run();
  endtask

  // Bursts

  function int payload_length(int rate, int rs_code, int kprime, int depth);
    int t = rs_code ? 8 : 16;
    return (tb_conv::coded_length(8 * depth * (kprime + 2 * t) + 6, rate) + 1) / 2;
  endfunction

  // Any code whose carrier payload is about as long as drawn, so the link that passes on it
  // reaches the good preamble anywhere from its first UW candidates to far past the last
  function void carrier_code(tb_burst a);
    int wanted = $urandom_range(LastPayloadSymbols, FirstPayloadSymbols);
    int limit;
    int error;
    int best;
    do begin
      a.rate = $urandom_range(4, 0);
      a.rs_code = 1'($urandom_range(1, 0));
      a.depth = $urandom_range(env.max_depth, 1);
      limit = a.rs_code ? 239 : 223;
      best = -1;
      for (int k = 1; k <= limit; k++) begin
        error = payload_length(a.rate, a.rs_code, k, a.depth) - wanted;
        if (error < 0) error = -error;
        if (best < 0 || error < best) begin
          best = error;
          a.kprime = k;
        end
      end
    end while (best > PayloadSlack);
    a.fill_payload();
    foreach (a.data[c]) foreach (a.data[c][j]) a.data[c][j] = 0;
  endfunction

  function tb_burst failed_of(int s, weak_kind_e kind, int amplitude, int level_qdb);
    tb_burst a = env.new_burst(s);
    if (!a.randomize() with {
          rs_code == 1;
          depth == 1;
          rate >= 2;
          kprime inside {[100 : 120]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    if (kind == WeakCarrier) carrier_code(a);
    else put_run(a, a.kprime - RunBytes - $urandom_range(4, 0), RunBytes, 8'h00);
    a.channel = 5'(s);
    a.sym_rate = env.sym_rate[s];
    a.uw_select = 2'(env.uw_select[s]);
    a.header_fault = HeaderBadCrc;
    a.amplitude = amplitude;
    a.freq_micro = int'($urandom_range(2 * OffsetLimitMicro, 0)) - OffsetLimitMicro;
    a.noise_free = level_qdb < 0;
    if (level_qdb >= 0) a.esn0_qdb = level_qdb;
    a.guard_symbols = GuardSymbols + $urandom_range(ExtraGuardSymbols, 0);
    return a;
  endfunction

  function tb_burst next_of(int s, tb_burst a, int ratio_db, int level_qdb);
    tb_burst b = env.new_burst(s);
    if (!b.randomize() with {kprime <= 40;}) env.fail_now("burst randomize failed");
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.amplitude = int'(a.amplitude * 10.0 ** (-ratio_db / 20.0));
    b.freq_micro = a.freq_micro + int'($urandom_range(4 * BinMicro, 0)) - 2 * BinMicro;
    b.noise_free = level_qdb < 0;
    if (level_qdb >= 0) b.esn0_qdb = level_qdb;
    b.lead_symbols = 0;
    b.guard_symbols = GuardSymbols;
    return b;
  endfunction

  // Plan

  // Channels 0 to 5 take carrier payloads, 6 a run that the chain reaches and 7 a run that a
  // scheduled window opens on. Channels 2 and 5 send the good burst 9 to 12 dB weaker, the others
  // 6 dB, and the noise-free and 10 dB pairs alternate by channel and round. Rounds are drawn in
  // turn, so the short form runs the first round of the full one.
  function void plan();
    int rates[4] = '{64000, 512000, 128000, 256000};
    real code_rates[5] = '{0.5, 2.0 / 3.0, 0.75, 5.0 / 6.0, 0.875};
    weak_kind_e kind;
    int ratio;
    int level;
    int amplitude;
    int first_constant;
    int last_constant;
    int open_symbol;
    real symbols_per_byte;
    tb_burst a;
    tb_burst b;
    for (int k = 0; k < rounds; k++) begin
      for (int s = 0; s < active; s++) begin
        kind = s == 6 ? WeakRunLink : s == 7 ? WeakRunWindow : WeakCarrier;
        ratio = kind == WeakCarrier && (s == 2 || s == 5) ? $urandom_range(12, 9) : 6;
        level = (s + k) % 2 == 0 ? -1 : 40;
        amplitude = ratio > 6 ? $urandom_range(900, 600) : $urandom_range(900, 500);
        env.set_channel(s, rates[s%4], $urandom_range(3, 0), AcqBins);
        a = failed_of(s, kind, amplitude, level < 0 ? -1 : level + 4 * ratio);
        b = next_of(s, a, ratio, level);
        kind_of[b.id] = kind;
        if (kind == WeakRunWindow) begin
          symbols_per_byte = 4.0 / code_rates[a.rate];
          first_constant = tb_tests_load::HeaderEndSymbols + EncoderSymbols + RunEdgeSymbols +
              int'($ceil(run_end_symbol[a.id] - symbols_per_byte * RunBytes));
          last_constant = tb_tests_load::HeaderEndSymbols + int'($floor(run_end_symbol[a.id])) - 1 - RunEdgeSymbols;
          open_symbol = $urandom_range(last_constant - FftEndSymbols, first_constant);
          window_start[b.id] = 4 * open_symbol;
          a.in_window = 0;
        end
        pair(s, a, b, $sformatf("%s, %0d dB weaker, %s, %0d extra guard symbols, %0.2f bins",
                                kind == WeakCarrier ? "carrier payload" : kind == WeakRunLink ?
                                "run of 0x00 reached by a link" : "window on a run of 0x00", ratio,
                                level < 0 ? "noise-free" : "10 dB", a.guard_symbols - GuardSymbols,
                                (b.freq_micro - a.freq_micro) / real'(BinMicro)), kind != WeakRunWindow);
        queue[s].push_back(failed[s].size() - 1);
      end
    end
  endfunction

  // Rounds

  // The channel is idle with every earlier sample taken, so search begins at the pair's first
  // sample and the groups of four start there
  task start_pair(int s, int n);
    tb_burst a = failed[s][n];
    tb_burst b = good[s][n];
    tb_expect e;
    longint base = stream_base[s] + stream[s].size();
    if (base != env.driver.queued[s]) env.fail_now($sformatf("ch %0d: stream out of step", s));
    env.set_channel(s, a.sym_rate, a.uw_select, AcqBins);
    thresholds[s] = int'(0.6 * 2.0 * b.amplitude * b.amplitude);
    load.setup(s, thresholds[s], kind_of[b.id] != WeakRunWindow);
    search_start[b.id] = base;

    // The hdr_fail report's Es/N0 comes from the header alone and is not held to the limit
    render(s, a);
    if (failed_reported[a.id]) begin
      e = tb_model::predict(a);
      e.check_esn0 = 0;
      env.scoreboard.expect_report(e);
    end
    render(s, b);
    e = tb_model::predict(b);
    e.rotation = 0;
    env.scoreboard.expect_report(e);
    board.outcomes.expect_burst(b);
    if (window_start.exists(b.id)) begin
      window_open[b.id] = a.preamble_start() + window_start[b.id];
      window_length[b.id] = int'((b.last_sample_index - window_open[b.id]) / 4) + WindowTailSymbols;
      window_close[b.id] = window_open[b.id] + 4 * window_length[b.id];
      env.regs.sw_window(s, window_open[b.id], window_length[b.id]);
    end
    gap(s, 4 * TailSymbols, load.sigma_of(b));
    dump(s, b);
    push_rest(s);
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

  // The last detection before the good preamble is the link that tracks into it, and the log
  // gives its tracked symbol at the preamble's first instant
  function void report_pair(int s, int n);
    tb_burst a = failed[s][n];
    tb_burst b = good[s][n];
    real preamble = b.preamble_start() + (b.timing_step + 0.5) / 1024.0;
    longint link = -1;
    foreach (detections[s][m]) begin
      if (detections[s][m] >= a.first_index && detections[s][m] < preamble) link = detections[s][m];
    end
    $display("WEAK %s ch %0d pair %0d: %s, failed payload of %0d symbols at amp %0d, good amp %0d rate %0d RS %0d k' %0d I %0d, last link before it at %0d, good preamble at its tracked symbol %0.1f, %s",
             name, s, n, label_of[b.id], a.payload_symbols, a.amplitude, b.amplitude, b.rate, b.rs_code, b.kprime,
             b.depth, link, link < 0 ? -1.0 : (preamble - link - LinkSamples - 2) / 4.0,
             board.lost.exists(b.id) ? "lost" : outcome_of(b));
  endfunction

  task run();
    int lost = 0;
    int count = 0;
    int taken = 0;
    bit more;
    string names = "";
    plan();
    for (int s = 0; s < active; s++) begin
      stream_base[s] = env.driver.queued[s];
      launched[s] = good[s].size();
    end
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    do begin
      more = 0;
      for (int s = 0; s < active; s++) begin
        if (taken < queue[s].size()) start_pair(s, queue[s][taken]);
        if (taken + 1 < queue[s].size()) more = 1;
      end
      serve();
      finish_round();
      taken++;
    end while (more);

    for (int s = 0; s < active; s++) begin
      foreach (good[s][n]) begin
        check_pair(s, n);
        report_pair(s, n);
        count++;
        if (!board.lost.exists(good[s][n].id)) continue;
        lost++;
        names = $sformatf("%s %0d", names, good[s][n].id);
      end
      check_channel(s);
    end
    board.outcomes.close();
    $fclose(dump_file);
    $display("WEAK %s: %0d of %0d good bursts lost%s%s", name, lost, count, lost > 0 ? ", bursts" : "", names);
  endtask

endclass
