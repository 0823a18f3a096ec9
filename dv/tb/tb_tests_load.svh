// Top-level tests for load, bit identity, latency and the design review's cases

typedef enum int {
  CompareAll,
  CompareToa,
  CompareDecoded
} compare_e;

class tb_tests_load;

  localparam int UwEndSymbols = PreambleSymbols + UwSymbols;
  localparam int HeaderEndSymbols = UwEndSymbols + HeaderSymbols;

  // 575 MHz over 4 samples of 64 ksym/s
  localparam int SlowestGap = 2246;

  tb_env env;

  // Samples of one channel rendered but not yet given to the driver
  bit [31:0] held[$];

  bit watching;
  longint detections[$];
  bit [31:0] dropped_seen;
  longint first_drop;

  function new(tb_env env);
    this.env = env;
  endfunction

  function bit knows(string name);
    case (name)
      "identity", "hdr_fail_load", "recover_alone", "drop_toa", "drop_holdoff", "false_detect", "three_queued", "held_burst",
          "disable_points", "window_cases", "latency_worst":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "identity": identity();
      "hdr_fail_load": hdr_fail_load();
      "recover_alone": recover_alone();
      "drop_toa": drop_toa();
      "drop_holdoff": drop_toa(1);
      "false_detect": false_detect();
      "three_queued": three_queued();
      "held_burst": held_burst();
      "disable_points": disable_points();
      "window_cases": window_cases();
      "latency_worst": latency_worst();
      default: env.fail_now({"unknown test ", name});
    endcase
  endtask

  // Stimulus helpers

  function int pick_channel();
    return $urandom_range(env.channels - 1, 0);
  endfunction

  function int amplitude_level();
    return $urandom_range(850, 160);
  endfunction

  function tb_burst draw(int channel, int level, int kprime_max, int depth_max, int level_qdb, bit quiet = 0);
    tb_burst b = env.new_burst(channel);
    if (!b.randomize() with {
          kprime <= kprime_max;
          depth <= depth_max;
          noise_free == quiet;
          esn0_qdb == level_qdb;
          amplitude inside {[level : level + level / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(channel);
    b.sym_rate = env.sym_rate[channel];
    b.uw_select = 2'(env.uw_select[channel]);
    return b;
  endfunction

  function longint span_of(tb_burst b);
    b.transmit();
    return 4 * (b.lead_symbols + b.num_symbols() + b.guard_symbols);
  endfunction

  function real sigma_of(tb_burst b);
    return b.noise_free ? 0.0 : b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
  endfunction

  function int unsigned threshold_for(int channel, tb_burst bursts[$]);
    int unsigned level;
    env.plan[channel] = bursts;
    level = env.threshold(channel);
    env.plan[channel].delete();
    return level;
  endfunction

  // Renders a burst at the channel's next sample and queues it, like tb_env::send, but leaves the
  // samples in held when asked so that a test can feed them piece by piece
  function tb_expect post(tb_burst b, bit expected = 1, bit hold = 0);
    bit [31:0] words[$];
    tb_expect e;
    b.transmit();
    b.last_sample_cycle = -1;
    env.dump_codewords(b);
    tb_channel::render(b, env.driver.queued[b.channel], words);
    env.driver.watch[b.channel].push_back(b);
    if (hold) held = words;
    else env.driver.push(b.channel, words);
    e = tb_model::predict(b);
    b.in_window = expected;
    if (expected) env.scoreboard.expect_report(e);
    return e;
  endfunction

  function void post_zeros(int channel, longint samples);
    bit [31:0] words[$];
    repeat (samples) words.push_back('0);
    env.driver.push(channel, words);
  endfunction

  // Noise with a fixed seed, so that every run of a test sees the same samples
  function void post_noise(int channel, int samples, real sigma, int seed);
    bit [31:0] words[$];
    tb_channel::render_gap(samples, sigma, longint'(seed), words);
    env.driver.push(channel, words);
  endfunction

  // Hands held samples to the driver up to (not including) sample number last
  function void release_held(int channel, longint last);
    bit [31:0] words[$];
    while (held.size() != 0 && env.driver.queued[channel] + words.size() < last) words.push_back(held.pop_front());
    env.driver.push(channel, words);
  endfunction

  function tb_expect truncated_of(tb_burst b, bit header_known);
    tb_expect e = tb_model::predict(b);
    e.status = StatusTruncated;
    e.byte_count = 0;
    e.check_esn0 = 0;
    e.check_latency = 0;
    e.bytes.delete();
    foreach (e.corrected[c]) e.corrected[c] = 0;
    if (!header_known) e.header = '0;
    return e;
  endfunction

  task setup(int channel, int unsigned level, bit window = 1);
    env.regs.sw_threshold(channel, level);
    env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0);
    if (window) env.regs.sw_window(channel, tb_register_bfm::FreeRun);
  endtask

  task wait_accepted(int channel, longint count);
    while (env.driver.accepted[channel] < count) @(negedge env.vif.clk);
  endtask

  // Reset between the runs of one test. The driver is idle first, so no sample is held over
  // the reset and every run numbers its samples from 0.
  task restart();
    env.wait_done();
    @(negedge env.vif.clk);
    env.vif.rst_n = 0;
    @(posedge env.vif.clk);
    env.driver.flush();
    env.scoreboard.forget_all();
    env.monitor.ready_percent = 100;
    env.monitor.stall_chance = 0;
    env.driver.min_gap = 24;
    env.driver.max_gap = 48;
    env.scoreboard.check_latency = 1;
    repeat (16) @(negedge env.vif.clk);
    env.vif.rst_n = 1;
    tb_log::progress();
  endtask

  // Short bursts back to back at minimum guard on every channel but one, covering at least
  // span samples of each
  task load_others(int skip, longint span);
    tb_burst b;
    longint total;
    int level;
    for (int c = 0; c < env.channels; c++) begin
      if (c == skip) continue;
      env.random_channel(c);
      level = amplitude_level();
      total = 0;
      while (total < span) begin
        b = env.new_burst(c);
        if (!b.randomize() with {
              kprime <= 24;
              depth == 1;
              noise_free == 0;
              esn0_qdb inside {[40 : 60]};
              amplitude inside {[level : level + level / 8]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        b.guard_symbols = 8;
        if (total > 0) b.lead_symbols = 0;
        env.plan_burst(b, c);
        total += span_of(b);
      end
      env.configure(c);
    end
  endtask

  task send_others(int skip);
    for (int c = 0; c < env.channels; c++) begin
      if (c != skip) env.send_plan(c);
    end
  endtask

  // Every channel gets one sample per round at the peak input load
  function void peak_pace();
    env.driver.min_gap = 9 * env.channels;
    env.driver.max_gap = 9 * env.channels;
  endfunction

  // Detection points and drops, read back while no other register access runs
  task watch_detections(int channel);
    bit [31:0] count;
    bit [31:0] last = 0;
    watching = 1;
    detections.delete();
    dropped_seen = 0;
    first_drop = -1;
    fork
      while (watching) begin
        env.regs.read_channel(channel, tb_register_bfm::ChDetect, count);
        if (count != last) detections.push_back(env.driver.accepted[channel]);
        last = count;
        env.regs.read_channel(channel, tb_register_bfm::ChDropped, dropped_seen);
        if (dropped_seen != 0 && first_drop < 0) begin
          first_drop = env.driver.accepted[channel];
          tb_log::note($sformatf("channel %0d drops from about sample %0d", channel, first_drop));
        end
      end
    join_none
  endtask

  task stop_watching(string what);
    string line = "";
    watching = 0;
    repeat (20) @(negedge env.vif.clk);
    foreach (detections[k]) line = {line, $sformatf(" %0d", detections[k])};
    tb_log::note($sformatf("%s: detections after samples%s", what, line));
  endtask

  // Report comparison

  function void same_field(string what, string field, longint first, longint second);
    if (first != second) begin
      tb_log::error($sformatf("%s: %s is %0d, against %0d", what, field, second, first), {what, ": ", field});
    end
  endfunction

  // Every field of two reports of one burst, or the decoded ones with or without the TOA
  function void compare(tb_expect first, tb_expect second, string what, compare_e scope = CompareAll);
    tb_report a;
    tb_report b;
    if (first.received == null || second.received == null) begin
      tb_log::error($sformatf("%s: a report to compare is missing", what));
      return;
    end
    a = first.received;
    b = second.received;
    same_field(what, "channel", a.channel(), b.channel());
    same_field(what, "status", a.status(), b.status());
    same_field(what, "rotation", a.rotation(), b.rotation());
    same_field(what, "inner rate", a.rate(), b.rate());
    same_field(what, "RS code", a.rs_code(), b.rs_code());
    same_field(what, "depth", a.depth(), b.depth());
    same_field(what, "k'", a.kprime(), b.kprime());
    same_field(what, "spare", a.spare(), b.spare());
    same_field(what, "byte count", a.byte_count(), b.byte_count());
    for (int c = 0; c < 8; c++) same_field(what, $sformatf("corrected count %0d", c), a.corrected(c), b.corrected(c));
    if (a.beat[0] != b.beat[0]) begin
      tb_log::error($sformatf("%s: beat 0 %016h against %016h", what, b.beat[0], a.beat[0]), {what, ": beat 0"});
    end
    if (scope != CompareDecoded) begin
      same_field(what, "TOA", a.toa(), b.toa());
      if (a.beat[1] != b.beat[1]) begin
        tb_log::error($sformatf("%s: beat 1 %016h against %016h", what, b.beat[1], a.beat[1]), {what, ": beat 1"});
      end
    end
    if (scope == CompareAll) begin
      same_field(what, "frequency", a.freq_hz(), b.freq_hz());
      same_field(what, "Es/N0", a.esn0_qdb(), b.esn0_qdb());
      if (a.beat[2] != b.beat[2]) begin
        tb_log::error($sformatf("%s: beat 2 %016h against %016h", what, b.beat[2], a.beat[2]), {what, ": beat 2"});
      end
    end else begin
      tb_log::note($sformatf("%s: TOA %0d against %0d, frequency %0d against %0d, Es/N0 %0d against %0d", what, b.toa(),
                             a.toa(), b.freq_hz(), a.freq_hz(), b.esn0_qdb(), a.esn0_qdb()));
    end
    if (a.beat[3] != b.beat[3]) begin
      tb_log::error($sformatf("%s: beat 3 %016h against %016h", what, b.beat[3], a.beat[3]), {what, ": beat 3"});
    end
    if (a.bytes.size() != b.bytes.size()) begin
      same_field(what, "payload length", a.bytes.size(), b.bytes.size());
    end else begin
      foreach (a.bytes[j]) begin
        if (a.bytes[j] != b.bytes[j]) begin
          same_field(what, $sformatf("payload byte %0d", j), a.bytes[j], b.bytes[j]);
          break;
        end
      end
    end
    tb_log::note($sformatf("%s: compared %s", what, b.describe()));
  endfunction

  // Tests

  // One burst alone, with every other channel at peak load, and under random backpressure
  task identity();
    int channel = pick_channel();
    int level = amplitude_level();
    int seed = $urandom;
    tb_burst b;
    tb_burst list[$];
    tb_expect runs[3];
    int unsigned threshold;
    longint span;
    env.random_channel(channel);
    b = draw(channel, level, 32, 2, 40);
    list.push_back(b);
    threshold = threshold_for(channel, list);
    span = span_of(b);

    // Alone
    setup(channel, threshold);
    runs[0] = post(b);
    post_noise(channel, 192, sigma_of(b), seed);
    restart();

    // Every other channel busy
    load_others(channel, span + 768);
    setup(channel, threshold);
    peak_pace();
    runs[1] = post(b);
    post_noise(channel, 192, sigma_of(b), seed);
    send_others(channel);
    restart();

    // Output stalls
    env.scoreboard.check_latency = 0;
    env.monitor.ready_percent = 30;
    env.monitor.stall_chance = 2;
    env.monitor.stall_cycles = 4000;
    setup(channel, threshold);
    runs[2] = post(b);
    post_noise(channel, 192, sigma_of(b), seed);
    env.wait_done();

    compare(runs[0], runs[1], "alone against load");
    compare(runs[0], runs[2], "alone against backpressure");
  endtask

  // A failed header, then a good burst at minimum guard, alone and under load
  task hdr_fail_load();
    int channel = pick_channel();
    int level = amplitude_level();
    int seed = $urandom;
    header_fault_e faults[4] = '{HeaderBadCrc, HeaderBadRate, HeaderBadKprime, HeaderBadDepth};
    tb_burst failed;
    tb_burst good;
    tb_burst list[$];
    tb_expect first[2];
    tb_expect second[2];
    int unsigned threshold;
    longint span;
    env.random_channel(channel);
    failed = draw(channel, level, 32, 2, 40);
    failed.header_fault = faults[$urandom_range(3, 0)];
    failed.guard_symbols = 8;
    good = draw(channel, level, 32, 2, 40);
    good.lead_symbols = 0;
    list.push_back(failed);
    list.push_back(good);
    threshold = threshold_for(channel, list);
    span = span_of(failed) + span_of(good);

    setup(channel, threshold);
    first[0] = post(failed);
    second[0] = post(good);
    post_noise(channel, 192, sigma_of(good), seed);
    restart();

    load_others(channel, span + 768);
    setup(channel, threshold);
    peak_pace();
    first[1] = post(failed);
    second[1] = post(good);
    post_noise(channel, 192, sigma_of(good), seed);
    send_others(channel);
    env.wait_done();

    compare(first[0], first[1], "hdr_fail burst, alone against load");
    compare(second[0], second[1], "next burst, alone against load");
  endtask

  // A hdr_fail burst and a carrier drop, each followed at minimum guard by a good burst whose
  // report must equal the one it gets with silence in place of the failed burst
  task recover_alone();
    int channel = pick_channel();
    int level = amplitude_level();
    int seed = $urandom;
    header_fault_e faults[4] = '{HeaderBadCrc, HeaderBadRate, HeaderBadKprime, HeaderBadDepth};
    tb_burst failed;
    tb_burst dropped;
    tb_burst good[2];
    tb_burst list[$];
    tb_expect after[2][2];
    int unsigned threshold;
    env.random_channel(channel);
    failed = draw(channel, level, 32, 2, 40, 1);
    failed.header_fault = faults[$urandom_range(3, 0)];
    failed.guard_symbols = 8;
    dropped = env.new_burst(channel);
    if (!dropped.randomize() with {
          rate == 0;
          rs_code == 0;
          depth == 1;
          kprime >= 150;
          noise_free == 1;
          amplitude inside {[level : level + level / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    dropped.channel = 5'(channel);
    dropped.sym_rate = env.sym_rate[channel];
    dropped.uw_select = 2'(env.uw_select[channel]);
    dropped.carrier_drop_symbol = HeaderEndSymbols + 400;
    dropped.guard_symbols = 8;
    foreach (good[k]) begin
      good[k] = draw(channel, level, 32, 2, 40);
      good[k].lead_symbols = 0;
    end
    list = '{failed, good[0], dropped, good[1]};
    threshold = threshold_for(channel, list);

    setup(channel, threshold);
    watch_detections(channel);
    void'(post(failed));
    after[0][0] = post(good[0]);
    void'(post(dropped));
    after[1][0] = post(good[1]);
    post_noise(channel, 192, sigma_of(good[1]), seed);
    env.wait_done();
    stop_watching("after failures");
    restart();

    setup(channel, threshold);
    watch_detections(channel);
    post_zeros(channel, span_of(failed));
    after[0][1] = post(good[0]);
    post_zeros(channel, span_of(dropped));
    after[1][1] = post(good[1]);
    post_noise(channel, 192, sigma_of(good[1]), seed);
    env.wait_done();
    stop_watching("alone");

    compare(after[0][1], after[0][0], "burst after hdr_fail, against alone");
    compare(after[1][1], after[1][0], "burst after carrier drop, against alone");
  endtask

  // Output held until the channel drops samples inside a long burst, then the next burst's
  // report must equal the one it gets alone. With holdoff set, the run stops after the drop and
  // checks instead that nothing is detected in the rest of the abandoned burst.
  task drop_toa(bit holdoff = 0);
    int channel = pick_channel();
    int level = amplitude_level();
    int seed = $urandom;
    tb_burst first;
    tb_burst victim;
    tb_burst next;
    tb_burst list[$];
    tb_expect runs[2];
    int unsigned threshold;
    longint victim_end;
    env.random_channel(channel);
    first = draw(channel, level, 16, 1, 40);
    first.guard_symbols = 8;
    victim = env.new_burst(channel);
    if (!victim.randomize() with {
          rate == 0;
          rs_code == 0;
          depth == 1;
          kprime inside {[60 : 90]};
          noise_free == 0;
          esn0_qdb == 40;
          amplitude inside {[level : level + level / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    victim.channel = 5'(channel);
    victim.sym_rate = env.sym_rate[channel];
    victim.uw_select = 2'(env.uw_select[channel]);
    victim.lead_symbols = 0;
    victim.guard_symbols = 8;
    next = draw(channel, level, 32, 2, 40);
    next.lead_symbols = 0;
    list = '{first, victim, next};
    threshold = threshold_for(channel, list);

    // The report of the first burst is held, so the victim stalls past its header and overflows
    env.scoreboard.check_latency = 0;
    env.monitor.ready_percent = 0;
    setup(channel, threshold);
    watch_detections(channel);
    void'(post(first));
    void'(post(victim, 0));
    env.scoreboard.expect_report(truncated_of(victim, 1));
    runs[0] = post(next);
    post_noise(channel, 192, sigma_of(next), seed);
    victim_end = victim.first_index + victim.segment_samples;
    while (dropped_seen == 0 && env.driver.accepted[channel] < victim_end) @(negedge env.vif.clk);
    if (dropped_seen == 0) tb_log::error("no sample was dropped while the output was held");
    else tb_log::note($sformatf("first drop seen with %0d samples accepted", env.driver.accepted[channel]));
    env.monitor.ready_percent = 100;
    env.wait_done();
    stop_watching("after drops");
    if (holdoff) begin
      foreach (detections[k]) begin
        if (first_drop >= 0 && detections[k] > first_drop && detections[k] <= victim_end) begin
          tb_log::error($sformatf("detection seen at sample %0d, after the drop at %0d and before the burst's end at %0d",
                                  detections[k], first_drop, victim_end));
        end
      end
      return;
    end
    restart();

    setup(channel, threshold);
    watch_detections(channel);
    post_zeros(channel, span_of(first) + span_of(victim));
    runs[1] = post(next);
    post_noise(channel, 192, sigma_of(next), seed);
    env.wait_done();
    stop_watching("alone");

    // The detection after the hold-off may sit at another sample than the alone one, which moves
    // the frequency estimate, but the stamp must not move
    compare(runs[1], runs[0], "burst after drops, against alone", CompareToa);
  endtask

  // Strong noise that fails the peak test, then a good burst at minimum guard
  task false_detect();
    int channel = pick_channel();
    int level = amplitude_level();
    int seed = $urandom;
    tb_burst good;
    tb_burst list[$];
    tb_expect runs[2];
    int unsigned threshold;
    bit [31:0] failures;
    env.random_channel(channel);
    good = draw(channel, level, 32, 2, 40);
    good.lead_symbols = 0;
    list.push_back(good);
    threshold = threshold_for(channel, list);

    setup(channel, threshold);
    watch_detections(channel);
    post_noise(channel, 4 * 150, good.amplitude, seed);
    post_zeros(channel, 4 * 8);
    runs[0] = post(good);
    post_noise(channel, 192, sigma_of(good), seed + 1);
    env.wait_done();
    stop_watching("after noise");
    env.regs.read_channel(channel, tb_register_bfm::ChPeakFail, failures);
    if (failures == 0) tb_log::error("the noise segment never failed the peak test");
    restart();

    setup(channel, threshold);
    watch_detections(channel);
    post_zeros(channel, 4 * 158);
    runs[1] = post(good);
    post_noise(channel, 192, sigma_of(good), seed + 1);
    env.wait_done();
    stop_watching("alone");

    // The second detection lands at another sample than the alone one, so only the decoded
    // fields must agree. The measurements are checked against the model in both runs.
    compare(runs[1], runs[0], "burst after a failed peak test, against alone", CompareDecoded);
  endtask

  // Three short bursts back to back. The first report is held until the second header is in,
  // then the second report is held until the third header is in.
  task three_queued();
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst b[3];
    tb_burst list[$];
    tb_expect e[3];
    longint release_at;
    env.random_channel(channel);
    foreach (b[k]) begin
      b[k] = env.new_burst(channel);
      if (!b[k].randomize() with {
            rate == 4;
            rs_code == 1;
            depth == 1;
            kprime inside {[4 : 12]};
            noise_free == 0;
            esn0_qdb == 40;
            amplitude inside {[level : level + level / 8]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b[k].guard_symbols = 8;
      if (k > 0) b[k].lead_symbols = 0;
      env.plan_burst(b[k], channel);
      list.push_back(b[k]);
    end
    env.plan[channel].delete();

    env.scoreboard.check_latency = 0;
    env.monitor.ready_percent = 0;
    setup(channel, threshold_for(channel, list));
    watch_detections(channel);
    foreach (b[k]) e[k] = post(b[k]);
    env.send_gap(channel, 48);

    // Held longer, the third burst would stall before its UW for want of a descriptor and be
    // lost to a ring overflow, which the specification allows
    release_at = b[1].first_index + 4 * (b[1].lead_symbols + HeaderEndSymbols + 8);
    wait_accepted(channel, release_at);
    env.monitor.ready_percent = 100;
    while (e[0].received == null) @(negedge env.vif.clk);
    env.monitor.ready_percent = 0;

    release_at = b[2].first_index + 4 * (b[2].lead_symbols + HeaderEndSymbols + 8);
    wait_accepted(channel, release_at);
    repeat (2000) @(negedge env.vif.clk);
    env.monitor.ready_percent = 100;
    env.wait_done();
    stop_watching("three bursts");
    if (dropped_seen != 0) tb_log::error($sformatf("channel %0d dropped %0d samples", channel, dropped_seen));
  endtask

  // One channel's output held for a whole burst and released while other channels post headers
  task held_burst();
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst first;
    tb_burst held_one;
    tb_burst other;
    tb_burst list[$];
    bit [31:0] dropped;
    longint release_at;
    int slot = 0;
    env.random_channel(channel);
    first = draw(channel, level, 16, 1, 40);
    first.guard_symbols = 8;
    held_one = env.new_burst(channel);
    if (!held_one.randomize() with {
          rate == 4;
          rs_code == 1;
          depth == 1;
          kprime inside {[20 : 27]};
          noise_free == 0;
          esn0_qdb == 40;
          amplitude inside {[level : level + level / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    held_one.channel = 5'(channel);
    held_one.sym_rate = env.sym_rate[channel];
    held_one.uw_select = 2'(env.uw_select[channel]);
    held_one.lead_symbols = 0;
    list = '{first, held_one};
    release_at = span_of(first) + span_of(held_one) - 4 * (held_one.guard_symbols - 4);

    // Every other channel ends its header within a few symbols of the release
    for (int c = 0; c < env.channels; c++) begin
      if (c == channel) continue;
      env.random_channel(c);
      other = draw(c, amplitude_level(), 16, 1, $urandom_range(60, 40));
      other.lead_symbols = (release_at + 8 * slot) / 4 - HeaderEndSymbols;
      env.plan_burst(other, c);
      env.configure(c);
      slot++;
    end

    env.scoreboard.check_latency = 0;
    env.monitor.ready_percent = 0;
    setup(channel, threshold_for(channel, list));
    env.driver.min_gap = 5 * env.channels;
    env.driver.max_gap = 5 * env.channels;
    void'(post(first));
    void'(post(held_one));
    env.send_gap(channel, 48);
    send_others(channel);
    wait_accepted(channel, release_at);
    env.monitor.ready_percent = 100;
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDropped, dropped);
    if (dropped != 0) tb_log::error($sformatf("channel %0d dropped %0d samples", channel, dropped));
  endtask

  // Disables at chosen points of a burst, each re-enabled for the next one
  task disable_points();
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst bursts[$];
    tb_burst b;
    int unsigned threshold;
    int kinds[$] = '{0, 1, 2, 3, 4, 5, 6};
    kinds.shuffle();
    env.random_channel(channel);
    for (int k = 0; k < kinds.size() + 1; k++) begin
      b = env.new_burst(channel);
      if (!b.randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime inside {[16 : 40]};
            noise_free == 1;
            amplitude inside {[level : level + level / 8]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.channel = 5'(channel);
      b.sym_rate = env.sym_rate[channel];
      b.uw_select = 2'(env.uw_select[channel]);
      bursts.push_back(b);
    end
    threshold = threshold_for(channel, bursts);
    setup(channel, threshold);
    foreach (kinds[k]) disable_trial(channel, bursts[k], kinds[k], threshold);

    void'(post(bursts[kinds.size()]));
    env.send_gap(channel, 48);
    env.wait_done();
  endtask

  // Kinds: 0 while waiting for the FFT, 1 while collecting the FFT input, 2 tracking before the
  // UW, 3 after the UW before the header is in, 4 in the payload, 5 in the payload with the
  // samples stopped, 6 before the UW with the samples stopped
  task disable_trial(int channel, tb_burst b, int kind, int unsigned threshold);
    tb_expect e;
    bit [31:0] earlier;
    bit [31:0] count;
    bit [31:0] status;
    bit [31:0] config_word;
    longint start;
    longint uw_end;
    longint header_end;
    longint point = -1;
    int cycles = 0;

    e = post(b, 0, 1);
    start = b.first_index + 4 * b.lead_symbols;
    uw_end = start + 4 * UwEndSymbols + 4;
    header_end = start + 4 * HeaderEndSymbols + 4;

    // Detection point, read back one sample at a time
    if (kind <= 1) begin
      env.regs.read_channel(channel, tb_register_bfm::ChDetect, earlier);
      count = earlier;
      while (count == earlier && held.size() != 0) begin
        release_held(channel, env.driver.queued[channel] + 1);
        wait_accepted(channel, env.driver.queued[channel]);
        repeat (40) @(negedge env.vif.clk);
        env.regs.read_channel(channel, tb_register_bfm::ChDetect, count);
      end
      if (count == earlier) begin
        tb_log::error($sformatf("trial %0d: burst %0d never detected", kind, b.id));
        return;
      end
      point = env.driver.accepted[channel];
    end

    case (kind)
      0: point += 544;
      1: point += $urandom_range(500, 40);
      2: point = $urandom_range(int'(uw_end - 24 - start), 4 * 180) + start;
      3: point = $urandom_range(4 * 36, 16) + uw_end;
      default: begin
        if (kind == 6) point = $urandom_range(int'(uw_end - 24 - start), 4 * 180) + start;
        else point = $urandom_range(int'(b.last_sample_index - 64 - header_end), 4 * 16) + header_end;
      end
    endcase

    release_held(channel, point);
    wait_accepted(channel, point);
    if (kind inside {1, 2, 3, 4}) release_held(channel, b.first_index + b.segment_samples);
    if (kind inside {5, 6}) repeat (3000) @(negedge env.vif.clk);
    else repeat ($urandom_range(60, 0)) @(negedge env.vif.clk);

    if (kind >= 3 && kind <= 5) env.scoreboard.expect_report(truncated_of(b, kind != 3));
    config_word = {18'd0, 6'(env.acq_bins[channel]), 2'd0, 2'(env.uw_select[channel]), 4'd0};
    env.regs.write_ok(tb_register_bfm::channel_address(channel, tb_register_bfm::ChCfg), config_word);
    tb_log::note($sformatf("trial %0d: disabled burst %0d at sample %0d of %0d to %0d", kind, b.id, point, start,
                           b.last_sample_index));

    do begin
      env.regs.read_channel(channel, tb_register_bfm::ChStatus, status);
      cycles += 10;
    end while (status[1:0] != 0 && cycles < 100000);
    if (status[1:0] != 0) tb_log::error($sformatf("trial %0d: channel never went idle after the disable", kind));
    if (status[2]) tb_log::error($sformatf("trial %0d: disable still pending while idle", kind));

    release_held(channel, b.first_index + b.segment_samples);
    env.wait_done();
    env.regs.write_ok(tb_register_bfm::channel_address(channel, tb_register_bfm::ChWinCmd), 32'h2);
    setup(channel, threshold);
  endtask

  // A window opened in the past, a next window queued while a burst runs past the current
  // close, and a window already closed when it is armed
  task window_cases();
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst b[4];
    tb_burst list[$];
    bit [31:0] value;
    longint start;
    longint close;
    env.random_channel(channel);
    foreach (b[k]) begin
      b[k] = draw(channel, level, 24, 1, 40, 1);
      list.push_back(b[k]);
    end
    setup(channel, threshold_for(channel, list), 0);

    // Open 200 samples after the start, armed once 1000 samples have passed, closing in burst 0
    post_zeros(channel, 1200);
    wait_accepted(channel, 1000);
    void'(span_of(b[0]));
    close = 1200 + 4 * (b[0].lead_symbols + 150);
    env.regs.sw_window(channel, 200, int'((close - 200) / 4));
    void'(post(b[0]));

    // Queued while burst 0 runs past the close, opening with burst 1 and closing inside it
    start = env.driver.queued[channel];
    wait_accepted(channel, close + 64);
    close = start + 4 * (b[1].lead_symbols + 150);
    env.regs.sw_window(channel, start, int'((close - start) / 4));
    void'(post(b[1]));

    // The same once more for burst 2
    start = env.driver.queued[channel];
    wait_accepted(channel, close + 64);
    env.regs.sw_window(channel, start, b[2].lead_symbols + 150);
    void'(post(b[2]));
    env.send_gap(channel, 64);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 0) tb_log::error($sformatf("CH_STATUS %08h after the last window closed", value));

    // Closed long ago: discarded and counted, and burst 3 finds no window
    env.regs.sw_window(channel, 64, 16);
    env.send_gap(channel, 64);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChWinDiscard, value);
    if (value != 1) tb_log::error($sformatf("CH_WIN_DISCARD %0d after a window closed in the past", value));
    env.regs.read_ok(tb_register_bfm::RegIrqStatus, value);
    if (!value[1]) tb_log::error($sformatf("IRQ_STATUS %08h without WINDOW after a discard", value));
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 0) tb_log::error($sformatf("CH_STATUS %08h after a discarded window", value));
    void'(post(b[3], 0));
    env.send_gap(channel, 64);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, value);
    if (value != 3) tb_log::error($sformatf("CH_DETECT %0d after three bursts in windows", value));
  endtask

  // Every channel ends a longest burst together at 64 ksym/s, I at the build's maximum
  task latency_worst();
    tb_burst b;
    longint tail_from[32];
    bit ready;
    for (int c = 0; c < env.channels; c++) begin
      env.set_channel(c, 64000, $urandom_range(3, 0), 16);
      b = env.new_burst(c);
      if (!b.randomize() with {
            rate == 4;
            rs_code == 0;
            kprime == 223;
            depth == max_depth;
            noise_free == 1;
            amplitude inside {[300 : 600]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.lead_symbols = 16;
      b.guard_symbols = 8;
      env.plan_burst(b, c);
      env.configure(c);
    end

    // Well inside the demodulator and decoder capacity up to the last 32 symbols, then real time
    env.driver.min_gap = 4 * env.channels;
    env.driver.max_gap = 4 * env.channels;
    for (int c = 0; c < env.channels; c++) begin
      b = env.plan[c][0];
      env.send_plan(c, 16);
      tail_from[c] = b.last_sample_index - 4 * 32;
    end
    do begin
      repeat (100) @(negedge env.vif.clk);
      ready = 1;
      for (int c = 0; c < env.channels; c++) if (env.driver.accepted[c] < tail_from[c]) ready = 0;
    end while (!ready);
    env.driver.min_gap = SlowestGap;
    env.driver.max_gap = SlowestGap;
    env.wait_done();
  endtask

endclass
