// Good bursts behind hdr_fail bursts whose lengths step the chain of links across the next preamble

typedef enum int {
  FailedStronger,
  FailedEqual,
  FailedWeaker
} power_ratio_e;

class tb_chain_sweep extends tb_holdoff_sweep;

  localparam int LinkSymbols = 136;
  localparam int GuardSymbols = 8;
  localparam int HeaderEndSymbols = PreambleSymbols + UwSymbols + HeaderSymbols;
  localparam int FineFirst = 12;
  localparam int FineLast = 24;
  localparam int WeakerQdb = 40;

  // Short mode, per Es/N0: ratio and preamble symbols held, the offset rotating with the level
  localparam power_ratio_e ShortRatios[6] = '{FailedWeaker, FailedWeaker, FailedWeaker, FailedEqual, FailedStronger,
                                              FailedStronger};
  localparam int ShortHeld[6] = '{12, 16, 24, 40, 104, 112};

  int levels[3] = '{-1, 40, 24};
  int weak_amplitude[8];
  power_ratio_e ratio_of[int];
  int held_of[int];
  int level_index_of[int];

  function new(tb_env env, string name);
    super.new(env, name);
    env.cycle_limit = 200000000;
  endfunction

  static task start(tb_env env, string name);
    tb_chain_sweep test = new(env, name);
    test.run();
  endtask

  // We take search to resume just after the last header symbol, with a link there and then every
  // 136 symbols. The failed payload is cut so that the second link's FFT window ends the given
  // number of symbols into the next preamble. A later resume shifts every point by the delay.
  function tb_burst make_cut(int s, int amplitude, int above_qdb, int held, int sign);
    tb_burst b = env.new_burst(s);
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
    if (level_of[s] >= 0) b.esn0_qdb = level_of[s] + above_qdb;
    b.amplitude = amplitude;
    b.freq_micro = sign * b.freq_limit_micro;
    b.guard_symbols = GuardSymbols;
    b.header_fault = header_fault_e'($urandom_range(4, 1));
    kept_symbols[b.id] = HeaderEndSymbols + 2 * LinkSymbols - GuardSymbols - held;
    alternating_of[b.id] = 0;
    strong_pair[b.id] = above_qdb > 0;
    held_of[b.id] = held;
    return b;
  endfunction

  // Rate 1/2 below 10 dB, where the reference model's error-free decoding holds
  function tb_burst make_next(int s, int amplitude, int above_qdb, int sign);
    tb_burst b = env.new_burst(s);
    int level = level_of[s] < 0 ? -1 : level_of[s] + above_qdb;
    int top_rate = level >= 0 && level < 40 ? 0 : 4;
    if (!b.randomize() with {
          rate <= top_rate;
          kprime <= 8;
          depth == 1;
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.noise_free = level < 0;
    if (level >= 0) b.esn0_qdb = level;
    b.amplitude = amplitude;
    b.freq_micro = sign * b.freq_limit_micro;
    b.lead_symbols = 0;
    return b;
  endfunction

  // The weaker burst of a pair is at the channel's Es/N0 and the other shares its noise
  function void add_pair(int s, int l, power_ratio_e ratio, int held, int sign);
    int low = weak_amplitude[s];
    tb_burst f;
    tb_burst g;
    case (ratio)
      FailedStronger: begin
        f = make_cut(s, StrongGain * low, StrongQdb, held, sign);
        g = make_next(s, low, 0, sign);
      end
      FailedEqual: begin
        f = make_cut(s, low, 0, held, sign);
        g = make_next(s, low, 0, sign);
      end
      default: begin
        f = make_cut(s, low, 0, held, sign);
        g = make_next(s, int'($floor(low * $sqrt(10.0) + 0.5)), WeakerQdb, sign);
      end
    endcase
    ratio_of[f.id] = ratio;
    level_index_of[f.id] = l;
    failed[s].push_back(f);
    good[s].push_back(g);
  endfunction

  // Channels 0, 3 and 6 are noise-free, 1, 4 and 7 at 10 dB, 2 and 5 at 6 dB. A case is
  // held + 256 ratio + 65536 offset, so that the full list shuffles as integers. With +parts=P
  // and +part=i a run takes every P-th case of the shuffled lists from case i, so P runs on the
  // same seed share the sweep between them.
  virtual function void plan();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int signs[3] = '{0, 1, -1};
    int points[$];
    int cases[$];
    int channels[$];
    int dealt;
    int parts = 1;
    int part = 0;
    bit full = !$test$plusargs("short");
    void'($value$plusargs("parts=%d", parts));
    void'($value$plusargs("part=%d", part));

    for (int held = 0; held < LinkSymbols; held += 8) points.push_back(held);
    for (int held = FineFirst; held <= FineLast; held++) if (held % 8 != 0) points.push_back(held);

    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), EdgeBins);
      level_of[s] = levels[s%3];
      rule_of[s] = level_of[s] < 0 ? ThresholdQuarterPreamble : ThresholdThreeN;
      failure_of[s] = FailHeader;
      weak_amplitude[s] = $urandom_range(110, 100);
    end

    foreach (levels[l]) begin
      cases.delete();
      channels.delete();
      for (int s = 0; s < active; s++) if (s % 3 == l) channels.push_back(s);
      if (full) begin
        foreach (points[p]) for (int r = 0; r < 3; r++) for (int o = 0; o < 3; o++) cases.push_back(points[p] + 256 * r + 65536 * o);
        cases.shuffle();
      end else begin
        foreach (ShortHeld[j]) cases.push_back(ShortHeld[j] + 256 * int'(ShortRatios[j]) + 65536 * ((j + l) % 3));
      end
      dealt = 0;
      foreach (cases[c]) begin
        if (c % parts != part) continue;
        add_pair(channels[dealt%channels.size()], l, power_ratio_e'((cases[c] / 256) % 256), cases[c] % 256,
                 signs[cases[c]/65536]);
        dealt++;
      end
    end
  endfunction

  // A quarter of the weak preamble's power on the noise-free channels, 3N on the others
  virtual function int unsigned threshold_of(int s);
    if (level_of[s] < 0) return weak_amplitude[s] ** 2 / 2;
    return super.threshold_of(s);
  endfunction

  virtual function string pair_note(int s, int k);
    tb_burst f = failed[s][k];
    return $sformatf(", failed burst %s, cut for %0d preamble symbols in the second link's window", ratio_of[f.id].name(),
                     held_of[f.id]);
  endfunction

  task run();
    int pairs_by[3][3];
    int failures_by[3][3];
    tb_burst f;
    power_ratio_e ratio;
    super.run();
    for (int s = 0; s < active; s++) begin
      foreach (failed[s][k]) begin
        f = failed[s][k];
        pairs_by[level_index_of[f.id]][ratio_of[f.id]]++;
        if (verdict_of[f.id] != "") failures_by[level_index_of[f.id]][ratio_of[f.id]]++;
      end
    end
    foreach (levels[l]) begin
      for (int r = 0; r < 3; r++) begin
        ratio = power_ratio_e'(r);
        $display("CHAIN %s, %s: %0d of %0d pairs failed", levels[l] < 0 ? "noise-free" : $sformatf("%0.2f dB", levels[l] / 4.0),
                 ratio.name(), failures_by[l][r], pairs_by[l][r]);
      end
    end
  endtask

endclass
