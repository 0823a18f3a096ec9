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

// Late windows at 10 dB on which revision 25baa44, whose second early-miss case took any two
// blocks that are not data after two data blocks, ended the search inside the burst's own UW.
// The case file is dv/tests/cases/uw_block_late.txt. Each case carries its noise seed, so the
// samples are those that dv/model/uw_block_late.py searched.
class tb_uw_block_miss_fixed extends tb_late_estimates;

  localparam int CaseFields = 18;

  int case_of[int];
  int open_of[int];
  int start_of[int];
  int ended_of[int];
  longint sum_of[int];

  function new(tb_env env);
    super.new(env);
  endfunction

  static function int cases(tb_env env, output string lines[$]);
    string folder;
    string text;
    int file;
    if (!$value$plusargs("cases=%s", folder)) env.fail_now("no +cases folder given");
    file = $fopen({folder, "/uw_block_late.txt"}, "r");
    if (file == 0) env.fail_now({"cannot open ", folder, "/uw_block_late.txt"});
    while ($fgets(text, file)) if (text.len() >= 2 && text[0] != "#") lines.push_back(text);
    $fclose(file);
    if (lines.size() == 0) env.fail_now("uw_block_late.txt holds no case");
    return lines.size();
  endfunction

  // One case per channel, every field from the file
  function void plan_cases(const ref string lines[$], int first);
    int rates[4] = '{64000, 512000, 128000, 256000};
    int index, threshold, open_at, lead, guard, timing, amplitude, freq, phase, rotation, rate, rs, spare;
    int data, start, ended;
    int unsigned seed;
    longint sum;
    tb_burst b;
    count = 0;
    for (int s = 0; s < active && first + s < lines.size(); s++) begin
      if ($sscanf(lines[first+s], "%d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d", index, threshold,
                  open_at, lead, guard, timing, amplitude, freq, phase, rotation, rate, rs, spare, data, seed, sum,
                  start, ended) != CaseFields || index != first + s) begin
        env.fail_now($sformatf("case file line unreadable: %s", lines[first+s]));
      end
      channel_of[s] = s * env.channels / active;
      env.set_channel(channel_of[s], rates[s%4], 1, 16);
      b = env.new_burst(channel_of[s]);
      b.rate = rate;
      b.rs_code = 1'(rs);
      b.kprime = 1;
      b.depth = 1;
      b.fill_payload();
      b.data[0][0] = data;
      b.spare = 17'(spare);
      b.lead_symbols = lead;
      b.guard_symbols = guard;
      b.timing_step = timing;
      b.amplitude = amplitude;
      b.freq_micro = freq;
      b.phase_mdeg = phase;
      b.uw_rotation = rotation;
      b.noise_free = 0;
      b.esn0_qdb = 40;
      b.carrier_before_filter = 1;
      b.noise_seed = seed;
      b.noise_from_seed = 1;
      case_of[b.id] = index;
      open_of[b.id] = open_at;
      offset_of[b.id] = (open_at - 4 * lead) / 4;
      start_of[b.id] = start;
      ended_of[b.id] = ended;
      sum_of[b.id] = sum;
      slot_of[b.id] = s;
      env.plan_burst(b, channel_of[s]);
      bursts[s].push_back(b);
      if (env.threshold(channel_of[s]) != threshold) begin
        tb_log::error($sformatf("case %0d: CH_THRESHOLD %0d, the file has %0d", index,
                                env.threshold(channel_of[s]), threshold), $sformatf("placement fixed case %0d", index));
      end
      count++;
    end
  endfunction

  // The channel is idle with every earlier sample taken, so the groups of four start on the
  // burst's first sample and the window opens where the file puts it
  virtual function void place(tb_burst b, longint first_index, longint resume);
    if (first_index != resume) begin
      env.fail_now($sformatf("case %0d: search starts at %0d, not on the burst", case_of[b.id], resume));
    end
    window_open[b.id] = first_index + open_of[b.id];
  endfunction

  virtual function void dump(tb_burst b, const ref bit [31:0] words[$]);
    longint sum = 0;
    int value_i;
    int value_q;
    super.dump(b, words);
    foreach (words[n]) begin
      value_i = $signed(words[n][11:0]);
      value_q = $signed(words[n][27:16]);
      sum += (value_i < 0 ? -value_i : value_i) + (value_q < 0 ? -value_q : value_q);
    end
    if (sum != sum_of[b.id]) begin
      tb_log::error($sformatf("case %0d: samples sum to %0d, the file has %0d", case_of[b.id], sum, sum_of[b.id]),
                    $sformatf("samples fixed case %0d", case_of[b.id]));
    end
  endfunction

  // A channel left searching by the bursts before is disabled until idle, with its windows cancelled
  task idle_channels();
    bit [31:0] value;
    int cycles;
    for (int s = 0; s < active; s++) begin
      env.regs.sw_chan_cfg(channel_of[s], env.sym_rate[channel_of[s]], env.uw_select[channel_of[s]],
                           env.acq_bins[channel_of[s]] / 128.0, 0);
      cycles = 0;
      do begin
        env.regs.read_channel(channel_of[s], tb_register_bfm::ChStatus, value);
        cycles += 10;
      end while (value[1:0] != 0 && cycles < 100000);
      if (value[1:0] != 0) tb_log::error($sformatf("ch %0d: never idle after the disable", channel_of[s]));
      env.regs.sw_window_cancel(channel_of[s]);
    end
  endtask

  task run_cases(const ref string lines[$], int first);
    bit [31:0] misses_before[8];
    bit [31:0] misses;
    tb_burst b;
    active = env.channels < 8 ? env.channels : 8;
    for (int s = 0; s < active; s++) channel_of[s] = s * env.channels / active;
    idle_channels();
    plan_cases(lines, first);
    for (int s = 0; s < count; s++) env.regs.read_channel(channel_of[s], tb_register_bfm::ChUwMiss, misses_before[s]);
    active = count;
    run_planned(1);
    for (int s = 0; s < count; s++) begin
      b = bursts[s][0];
      env.regs.read_channel(channel_of[s], tb_register_bfm::ChUwMiss, misses);
      misses -= misses_before[s];
      $display("UW BLOCK FIXED case %0d %s uw 1 r %0d amp %0d, UW from %0d, 25baa44 ends on %0d: %s, CH_UW_MISS %0d",
               case_of[b.id], stimulus(b), b.uw_rotation, b.amplitude, start_of[b.id], ended_of[b.id],
               outcomes.outcome_of[b.id].name(), misses);
      if (misses != 0) begin
        tb_log::error($sformatf("case %0d ch %0d: CH_UW_MISS %0d on a late window in the preamble", case_of[b.id],
                                channel_of[s], misses), $sformatf("uw_miss fixed case %0d", case_of[b.id]));
      end
    end
    if (outcomes.spurious != 0) tb_log::error($sformatf("%0d reports match no burst", outcomes.spurious), "spurious");
  endtask

endclass

class tb_uw_block_miss;

  // The windows on a payload come first, because they need idle channels with every earlier
  // sample taken, which they leave behind for the late windows. The fixed cases come last and
  // make the channels idle themselves, so the drawn parts keep their draws.
  static task start(tb_env env, string name);
    tb_uw_block_miss_windows windows = new(env, name);
    tb_uw_block_miss_late late;
    tb_uw_block_miss_fixed fixed;
    string lines[$];
    int total;
    int step = env.channels < 8 ? env.channels : 8;
    windows.run_windows();
    late = new(env);
    late.run_blocks();
    total = tb_uw_block_miss_fixed::cases(env, lines);
    for (int first = 0; first < total; first += step) begin
      fixed = new(env);
      fixed.run_cases(lines, first);
    end
  endtask

endclass
