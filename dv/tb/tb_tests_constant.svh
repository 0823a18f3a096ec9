// Payloads that are a carrier, whole or in long runs

class tb_constant_tests;

  localparam int AcqBins = 16;
  localparam int ShortKprimeMax = 16;
  localparam int RunMargin = 8;
  localparam int FullRuns = 24;

  // The edge plan sends rate 1/2 carriers at 6 dB 0.2 to 0.25 of the symbol rate off, with the
  // acquisition range at 0.25, where the loop leaves its largest residual frequency
  localparam int EdgeAcqBins = 32;
  localparam int EdgeBursts = 64;
  localparam int EdgeFreqLowMicro = 200000;
  localparam int EdgeKprimeLow = 16;
  localparam int EdgeKprimeHigh = 48;
  localparam int EdgeDepthMax = 2;

  tb_env env;
  string name;
  int acq_bins;
  tb_tests_load load;
  tb_chain_scoreboard board;
  int dump_file;
  bit short_form;
  int unsigned thresholds[32];

  tb_burst pool[$];
  int used[$];
  tb_burst bursts[32][$];
  longint planned_samples[32];
  string label_of[int];

  // Everything sent on a channel, so that each burst is dumped from where its search began
  bit [31:0] stream[32][$];
  longint stream_base[32];
  longint search_start[int];

  function new(tb_env env, string name);
    this.env = env;
    this.name = name;
    acq_bins = name == "constant_edge" ? EdgeAcqBins : AcqBins;
    load = new(env);
    board = new();
    env.scoreboard = board;
    env.monitor.scoreboard = board;
    env.cycle_limit = 200000000;
    dump_file = $fopen("per_bursts.txt", "w");
    short_form = $test$plusargs("short");
  endfunction

  static task start(tb_env env, string name);
    tb_constant_tests test = new(env, name);
    test.run();
  endtask

  // Bursts

  // Mode 0 to 4 is that inner rate at 10 dB, mode 5 is rate 1/2 at 6 dB. Side 0 puts the carrier
  // at 0 Hz, 1 and 2 at the upper and lower edge of the acquisition range.
  function tb_burst draw(int mode, int side, int code, int interleave, int data_bytes);
    tb_burst b = env.new_burst(0);
    b.freq_limit_micro = acq_bins * 1000000 / 128;
    if (!b.randomize() with {
          rate == (mode == 5 ? 0 : mode);
          rs_code == code;
          depth == interleave;
          kprime == data_bytes;
          noise_free == 0;
          esn0_qdb == (mode == 5 ? 24 : 40);
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.freq_micro = side == 0 ? 0 : side == 1 ? b.freq_limit_micro : -b.freq_limit_micro;
    return b;
  endfunction

  function string setting(tb_burst b);
    string offset = b.freq_micro == 0 ? "0 Hz" : b.freq_micro > 0 ? "upper edge" : "lower edge";
    return $sformatf("rate %0d at %0.0f dB, RS %0d, I %0d, k' %0d, %s", b.rate, b.esn0_db(), b.rs_code ? 239 : 223,
                     b.depth, b.kprime, offset);
  endfunction

  function void add_constant(int value, int mode, int side, int code, bit full, int interleave);
    int limit = code ? 239 : 223;
    tb_burst b = draw(mode, side, code, interleave, full ? limit : $urandom_range(ShortKprimeMax, 1));
    foreach (b.data[c]) foreach (b.data[c][j]) b.data[c][j] = value;
    label_of[b.id] = $sformatf("every byte 0x%02h, %s", value, setting(b));
    place(b);
  endfunction

  // The run lies in the bytes as sent, where position j is byte j / I of codeword j % I, so that
  // it reaches the air as one stretch of constant symbols. At least RunMargin random bytes lie on
  // either side of it.
  function void add_run(int length, int value, int mode, int side, int code, int interleave);
    int limit = code ? 239 : 223;
    int lowest = (length + 2 * RunMargin + interleave - 1) / interleave;
    tb_burst b = draw(mode, side, code, interleave, $urandom_range(limit, lowest < limit ? lowest : limit));
    int first = $urandom_range(b.depth * b.kprime - length - RunMargin, RunMargin);
    for (int j = first; j < first + length; j++) b.data[j%b.depth][j/b.depth] = value;
    label_of[b.id] = $sformatf("%0d bytes 0x%02h from byte %0d, %s", length, value, first, setting(b));
    place(b);
  endfunction

  function void place(tb_burst b);
    b.transmit();
    pool.push_back(b);
  endfunction

  // Each burst goes to the channel with the fewest samples so far, longest first, so that every
  // channel ends at about the same time. The short form uses eight channels spread over the build.
  function void deal();
    int step = short_form && env.channels > 8 ? env.channels / 8 : 1;
    int best;
    for (int s = 0; s < env.channels; s += step) used.push_back(s);
    pool.rsort(item) with (item.num_symbols());
    foreach (pool[k]) begin
      best = used[0];
      foreach (used[n]) if (planned_samples[used[n]] < planned_samples[best]) best = used[n];
      bursts[best].push_back(pool[k]);
      planned_samples[best] += 4 * pool[k].num_symbols();
    end
  endfunction

  // Plans

  // Every pattern, offset, mode, RS code and k' size, with I stepping through 1 to MaxDepth, and
  // runs of both lengths and values in every mode
  function void plan_full();
    int index = 0;
    for (int full = 0; full < 2; full++) begin
      for (int code = 0; code < 2; code++) begin
        for (int mode = 0; mode < 6; mode++) begin
          for (int side = 0; side < 3; side++) begin
            for (int value = 0; value < 2; value++) begin
              add_constant(value ? 8'hFF : 8'h00, mode, side, code, full, 1 + (index / 2) % env.max_depth);
              index++;
            end
          end
        end
      end
    end
    for (int k = 0; k < FullRuns; k++) begin
      add_run(k % 2 ? 200 : 64, (k / 2) % 2 ? 8'hFF : 8'h00, (k / 4) % 6, k % 3, (k / 3) % 2, 1 + k % env.max_depth);
    end
  endfunction

  // Each row is value, mode, side, RS code and full k'
  function void plan_short();
    int rows[12][5] = '{
        '{8'h00, 0, 0, 0, 1},
        '{8'hFF, 1, 1, 1, 0},
        '{8'h00, 2, 2, 1, 1},
        '{8'hFF, 3, 0, 0, 1},
        '{8'h00, 4, 1, 0, 0},
        '{8'hFF, 4, 2, 1, 1},
        '{8'h00, 5, 0, 1, 0},
        '{8'hFF, 5, 1, 0, 1},
        '{8'h00, 5, 2, 0, 1},
        '{8'hFF, 5, 0, 1, 0},
        '{8'h00, 5, 1, 1, 0},
        '{8'hFF, 5, 2, 0, 0}
    };
    foreach (rows[k]) add_constant(rows[k][0], rows[k][1], rows[k][2], rows[k][3], rows[k][4], 1 + k % env.max_depth);
    add_run(64, 8'h00, 0, 1, 0, 1);
    add_run(200, 8'hFF, 5, 2, 1, env.max_depth);
    add_run(64, 8'hFF, 5, 0, 1, 2);
    add_run(200, 8'h00, 3, 0, 0, 1);
  endfunction

  // Every byte 0x00 or 0xFF in turn, k' and I small to keep the run short, because a slip comes
  // in the first hundred or so payload symbols. The full plan has EdgeBursts, +bursts=<n> fewer.
  function void plan_edge();
    int count = EdgeBursts;
    tb_burst b;
    void'($value$plusargs("bursts=%d", count));
    for (int k = 0; k < count; k++) begin
      b = draw(5, 0, k / 2 % 2, $urandom_range(EdgeDepthMax < env.max_depth ? EdgeDepthMax : env.max_depth, 1),
               $urandom_range(EdgeKprimeHigh, EdgeKprimeLow));
      b.freq_micro = $urandom_range(b.freq_limit_micro, EdgeFreqLowMicro);
      if (k % 4 >= 2) b.freq_micro = -b.freq_micro;
      foreach (b.data[c]) foreach (b.data[c][j]) b.data[c][j] = k % 2 ? 8'hFF : 8'h00;
      label_of[b.id] = $sformatf("every byte 0x%02h, %s, %0.4f of the symbol rate", k % 2 ? 8'hFF : 8'h00,
                                 setting(b), b.freq_micro * 1e-6);
      place(b);
    end
  endfunction

  // Channels

  // One amplitude range per channel keeps its threshold meaningful. Only a channel's first burst
  // has a lead, so the gaps are the guards of 8 to 32 symbols.
  function void setup_channel(int s, int position);
    int rates[4] = '{64000, 512000, 128000, 256000};
    int level = $urandom_range(850, 160);
    env.set_channel(s, rates[position%4], $urandom_range(3, 0), acq_bins);
    bursts[s].shuffle();
    foreach (bursts[s][k]) begin
      bursts[s][k].channel = 5'(s);
      bursts[s][k].sym_rate = env.sym_rate[s];
      bursts[s][k].uw_select = 2'(env.uw_select[s]);
      bursts[s][k].amplitude = level + $urandom_range(level / 8, 0);
      if (k > 0) bursts[s][k].lead_symbols = 0;
    end
    thresholds[s] = load.threshold_for(s, bursts[s]);
  endfunction

  // Search starts again after the last sample of the burst before, with the long average at
  // zero, so the floating-point receiver gets every sample from there
  function void dump(int s, tb_burst b);
    longint first = search_start[b.id];
    $fdisplay(dump_file, "burst %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.4f %0d %0d %0d %0d",
              b.id, b.channel, b.rate, b.rs_code, b.kprime, b.depth, b.noise_free, b.esn0_qdb, b.amplitude,
              thresholds[s], env.acq_bins[s], b.uw_select, b.freq_micro, b.timing_step, b.lead_symbols, first,
              b.toa_true, first, -1, first, env.max_depth);
    foreach (b.data[c]) foreach (b.data[c][j]) $fwrite(dump_file, "%02h", b.data[c][j]);
    $fwrite(dump_file, "\n");
    for (longint n = first; n < b.first_index + b.segment_samples; n++) $fwrite(dump_file, "%08h", stream[s][n-stream_base[s]]);
    $fwrite(dump_file, "\n");
  endfunction

  function void send_channel(int s);
    bit [31:0] words[$];
    tb_burst b;
    longint first = env.driver.queued[s];
    stream_base[s] = first;
    foreach (bursts[s][k]) begin
      b = bursts[s][k];
      search_start[b.id] = first;
      b.transmit();
      env.dump_codewords(b);
      words.delete();
      tb_channel::render(b, env.driver.queued[s], words);
      foreach (words[n]) stream[s].push_back(words[n]);
      env.driver.watch[s].push_back(b);
      env.driver.push(s, words);
      env.scoreboard.expect_report(tb_model::predict(b));
      board.outcomes.expect_burst(b);
      dump(s, b);
      first = b.last_sample_index + 1;
    end
    env.send_gap(s, 48, load.sigma_of(b));
  endfunction

  // Checks

  function string outcome_of(tb_burst b);
    tb_report r;
    foreach (board.history[n]) begin
      r = board.history[n];
      if (r.channel() != b.channel) continue;
      if (real'(r.toa()) - b.toa_true > tb_chain_scoreboard::ToaWindow) continue;
      if (real'(r.toa()) - b.toa_true < -tb_chain_scoreboard::ToaWindow) continue;
      return $sformatf("%s, Es/N0 %0.2f dB", r.status() == 0 ? "ok" : r.status() == 1 ? "rs_fail" :
                       r.status() == 2 ? "hdr_fail" : "truncated", r.esn0_qdb() / 4.0);
    end
    return "no report";
  endfunction

  task check_channel(int s);
    bit [31:0] value;
    env.regs.read_channel(s, tb_register_bfm::ChOk, value);
    if (value != bursts[s].size()) tb_log::error($sformatf("ch %0d: CH_OK %0d, expected %0d", s, value, bursts[s].size()));
    env.regs.read_channel(s, tb_register_bfm::ChDropped, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_DROPPED %0d", s, value));
    foreach (bursts[s][k]) begin
      $display("CONSTANT burst %0d ch %0d, %s: %s", bursts[s][k].id, s, label_of[bursts[s][k].id], outcome_of(bursts[s][k]));
    end
  endtask

  task run();
    int total = 0;
    longint deadline;
    if (name == "constant_edge") plan_edge();
    else if (short_form) plan_short();
    else plan_full();
    deal();
    env.driver.min_gap = 9 * used.size();
    env.driver.max_gap = 12 * used.size();
    foreach (used[n]) begin
      if (bursts[used[n]].size() == 0) continue;
      setup_channel(used[n], n);
      load.setup(used[n], thresholds[used[n]]);
      send_channel(used[n]);
      total += bursts[used[n]].size();
    end

    // A lost burst leaves its report outstanding, so we stop waiting well past the latency limit
    while (!env.driver.idle()) #(10 * 1000);
    deadline = tb_log::cycle() + 60000;
    while (env.scoreboard.outstanding() != 0 && tb_log::cycle() < deadline) #(10 * 1000);
    #(10 * 3000);
    board.close();
    $fclose(dump_file);

    foreach (used[n]) if (bursts[used[n]].size() != 0) check_channel(used[n]);
    $display("CONSTANT %0d bursts, %0d ok, %0d failed", total, board.outcomes.bursts - board.outcomes.failures,
             board.outcomes.failures);
    env.require(board.outcomes.bursts == total, "burst count");
  endtask

endclass
