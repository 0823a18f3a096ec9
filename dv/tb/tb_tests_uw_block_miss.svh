// Real bursts whose first search blocks read as data ahead of blocks that do not

// Late windows at 10 dB with the carrier ahead of the receive filter. The UW starts on the first
// few symbols of a search block, so four blocks of UW chips end before the symbol that confirms it.
class tb_uw_block_miss_late extends tb_late_estimates;

  localparam int UwSearchStart = 120;
  localparam int BlockSymbols = 16;
  localparam int TrackOffset = 546;

  // Tracked symbol of the first UW chip, by burst: the one planned and the one placed
  int uw_start_of[int];
  int placed_start_of[int];

  function new(tb_env env);
    super.new(env);
  endfunction

  // Rate and RS code drawn, k' = 1, I = 1, offsets 0.05 to 0.08 of the symbol rate either way, and
  // every rotation. The UW patterns keep their order over the channels from a drawn first one, so
  // each goes to two of eight. The window puts the first UW chip on symbol 0 or 1 of search
  // block 1 or 2 (tracked symbols 16, 17, 32 and 33), where four blocks of nearly all UW chips come
  // before the confirming symbol, and so opens about 87 to 104 symbols into the preamble. Block 0
  // would need D later than 119 symbols.
  function void plan_blocks();
    int starts[4] = '{16, 17, 32, 33};
    int first_uw = $urandom_range(3, 0);
    tb_burst b;
    int slot;
    setup_channels();
    for (int s = 0; s < active; s++) env.uw_select[channel_of[s]] = (first_uw + s) % 4;
    for (int k = 0; k < count; k++) begin
      slot = k % active;
      b = env.new_burst(channel_of[slot]);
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
      b.carrier_before_filter = 1;
      b.uw_rotation = $urandom_range(3, 0);
      uw_start_of[b.id] = starts[$urandom_range(3, 0)];
      quarter_of[b.id] = (k + k / active) % 4;
      offset_of[b.id] = UwSearchStart - uw_start_of[b.id];
      slot_of[b.id] = slot;
      env.plan_burst(b, channel_of[slot]);
      bursts[slot].push_back(b);
    end
  endfunction

  // Tracked symbol k is taken at D + 546 + 4k, so the first UW chip is the symbol whose instant
  // lies nearest the I-rail instant of preamble symbol 256. The window then moves by as many whole
  // symbols as put the planned one there.
  function int uw_start(tb_burst b, longint first_index);
    real instant = first_index + 4 * b.lead_symbols + (b.timing_step + 0.5) / 1024.0 + 4 * PreambleSymbols;
    return int'($floor((instant - window_open[b.id] - TrackOffset) / 4.0 + 0.5));
  endfunction

  virtual function void place(tb_burst b, longint first_index, longint resume);
    int shift;
    super.place(b, first_index, resume);
    shift = uw_start(b, first_index) - uw_start_of[b.id];
    window_open[b.id] += 4 * shift;
    offset_of[b.id] += shift;
    placed_start_of[b.id] = uw_start(b, first_index);
  endfunction

  function string block_stimulus(tb_burst b);
    return $sformatf("%s uw %0d r %0d amp %0d, UW from tracked symbol %0d", stimulus(b), b.uw_select,
                     b.uw_rotation, b.amplitude, placed_start_of[b.id]);
  endfunction

  // Every first detection here holds the preamble, so no search may end without its UW
  task run_blocks();
    bit [31:0] misses_before[8];
    bit [31:0] misses;
    int lost = 0;
    count = 512;
    void'($value$plusargs("bursts=%d", count));
    active = env.channels < 8 ? env.channels : 8;
    plan_blocks();
    for (int s = 0; s < active; s++) env.regs.read_channel(channel_of[s], tb_register_bfm::ChUwMiss, misses_before[s]);
    run_planned(1);
    for (int s = 0; s < active; s++) begin
      foreach (bursts[s][k]) begin
        if (placed_start_of[bursts[s][k].id] != uw_start_of[bursts[s][k].id]) begin
          tb_log::error($sformatf("%s: planned from symbol %0d", block_stimulus(bursts[s][k]),
                                  uw_start_of[bursts[s][k].id]), $sformatf("placement burst %0d", bursts[s][k].id));
        end
        if (outcomes.outcome_of[bursts[s][k].id] == OutcomeOk) continue;
        lost++;
        $display("UW BLOCK CASE %s: %s", block_stimulus(bursts[s][k]), outcomes.outcome_of[bursts[s][k].id].name());
      end
      env.regs.read_channel(channel_of[s], tb_register_bfm::ChUwMiss, misses);
      misses -= misses_before[s];
      if (misses != 0) begin
        tb_log::error($sformatf("ch %0d: CH_UW_MISS %0d after late windows on the preamble", channel_of[s], misses),
                      $sformatf("uw_miss ch %0d", channel_of[s]));
      end
    end
    if (outcomes.spurious != 0) tb_log::error($sformatf("%0d reports match no burst", outcomes.spurious), "spurious");
    $display("UW BLOCK late windows: %0d of %0d bursts not ok", lost, count);
  endtask

endclass

// Windows on an undetected burst's payload whose first detection is 5 to 7 bins off the next
// burst's carrier. The case file is dv/tests/cases/uw_block_miss.txt.
class tb_uw_block_miss_windows extends tb_coarse_window;

  int case_on[Slots];
  bit [31:0] misses_before[Slots];
  bit [31:0] peak_fails_before[Slots];
  int misses_of[int];
  int peak_fails_of[int];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task start_case(int s, int k);
    env.regs.read_channel(s, tb_register_bfm::ChUwMiss, misses_before[s]);
    env.regs.read_channel(s, tb_register_bfm::ChPeakFail, peak_fails_before[s]);
    case_on[s] = k;
    super.start_case(s, k);
  endtask

  virtual task finish_round();
    bit [31:0] value;
    super.finish_round();
    for (int s = 0; s < active; s++) begin
      if (case_on[s] < 0) continue;
      env.regs.read_channel(s, tb_register_bfm::ChUwMiss, value);
      misses_of[case_on[s]] = value - misses_before[s];
      env.regs.read_channel(s, tb_register_bfm::ChPeakFail, value);
      peak_fails_of[case_on[s]] = value - peak_fails_before[s];
      case_on[s] = -1;
    end
  endtask

  // A first detection that passed its peak test holds B's preamble, so its search must find the UW
  virtual function void check_case(int s, int n, int k);
    super.check_case(s, n, k);
    $display("UW BLOCK case %0d ch %0d: coarse error %0.2f bins, CH_PEAK_FAIL %0d, CH_UW_MISS %0d", k, s,
             error_of[k], peak_fails_of[k], misses_of[k]);
    if (peak_fails_of[k] == 0 && misses_of[k] != 0) begin
      tb_log::error($sformatf("case %0d: CH_UW_MISS %0d behind a first detection %0.2f bins off that passed its peak test",
                              k, misses_of[k], error_of[k]), $sformatf("uw_miss case %0d", k));
    end
  endfunction

  task run_windows();
    foreach (case_on[s]) case_on[s] = -1;
    run();
  endtask

endclass

class tb_uw_block_miss;

  // The windows on a payload come first, because they need idle channels with every earlier
  // sample taken, which they leave behind for the late windows
  static task start(tb_env env, string name);
    tb_uw_block_miss_windows windows = new(env, name);
    tb_uw_block_miss_late late;
    windows.run_windows();
    late = new(env);
    late.run_blocks();
  endtask

endclass
