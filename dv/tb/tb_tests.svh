// Top-level tests

`include "tb_tests_per.svh"
`include "tb_tests_chain.svh"
`include "tb_tests_late.svh"
`include "tb_tests_review.svh"
`include "tb_tests_holdoff_sweep.svh"
`include "tb_tests_chain_sweep.svh"
`include "tb_tests_chain_coarse.svh"
`include "tb_tests_coarse_window.svh"
`include "tb_tests_carrier_handover.svh"
`include "tb_tests_weak_next.svh"
`include "tb_tests_constant.svh"
`include "tb_tests_estimates.svh"
`include "tb_tests_toa.svh"
`include "tb_tests_uw_block_miss.svh"
`include "tb_tests_report_limits.svh"

class tb_tests;

  tb_env env;
  tb_tests_load load;

  function new(tb_env env);
    this.env = env;
    load = new(env);
  endfunction

  function int pick_channel();
    return $urandom_range(env.channels - 1, 0);
  endfunction

  function int amplitude_level();
    return $urandom_range(850, 160);
  endfunction

  task randomize_burst(tb_burst b);
    if (!b.randomize()) env.fail_now("burst randomize failed");
  endtask

  task run(string name);
    env.start();
    case (name)
      "clean": clean();
      "esn0_10": noisy(40, 4);
      "esn0_6": noisy(24, 4);
      "backpressure": backpressure();
      "reset": reset_in_traffic();
      "back_to_back": back_to_back();
      "codes": codes();
      "rs_errors": rs_errors();
      "hdr_fail": hdr_fail();
      "rotation": rotation();
      "freq_edge": freq_edge();
      "truncated": truncated();
      "multichannel": multichannel();
      "same_cycle": same_cycle();
      "windows": windows();
      "window_close": window_close();
      "window_race": window_race();
      "window_cancel_closed": window_cancel_closed();
      "holdoff_payload": holdoff_payload();
      "pps": pps();
      "disable": disable_channel();
      "toa_rms": toa_rms();
      "toa_offset": tb_toa_offset::start(env);
      "registers": registers();
      "full_load": full_load();
      "firmware": firmware();
      "reg_map": reg_map();
      "counters": counters();
      "disable_regs": disable_regs();
      "reset_traffic": reset_traffic();
      "chain_runs", "chain_runs_end", "chain_carrier", "chain_windows", "chain_run_window": begin
        tb_chain_tests::start(env, name);
      end
      "late_window": tb_late_tests::start(env);
      "late_4db": tb_late_low::start(env);
      "holdoff_edge": tb_review_tests::start(env, name);
      "late_esn0": tb_review_tests::start(env, name);
      "holdoff_hdr_fail", "holdoff_uw_miss", "holdoff_truncated", "holdoff_6db", "holdoff_spacing": begin
        tb_holdoff_sweep::start(env, name);
      end
      "chain_sweep": tb_chain_sweep::start(env, name);
      "chain_coarse": tb_chain_coarse::start(env, name);
      "coarse_window", "rotation_early_link": tb_coarse_window::start(env, name);
      "uw_block_miss": tb_uw_block_miss::start(env, name);
      "carrier_handover": tb_carrier_handover::start(env, name);
      "weak_next": tb_weak_next::start(env, name);
      "constant_payload", "constant_edge": tb_constant_tests::start(env, name);
      "esn0_offset": tb_esn0_offset::start(env);
      "esn0_hdr_offset": tb_esn0_hdr_offset::start(env);
      "late_esn0_short", "late_rotation", "late_rotation_noise", "esn0_short_offset": tb_late_estimates::start(env, name);
      "esn0_hdr_fail", "rotation_late_6db": tb_report_limits::start(env, name);
      "per", "per_short", "sweep": begin
        tb_per_tests extra = new(env);
        extra.run(name);
      end
      default: begin
        if (load.knows(name)) load.run(name);
        else env.fail_now({"unknown test ", name});
      end
    endcase
    env.finish();
  endtask

  // Rate 1/2, RS(255,223), I = 1 on one channel
  task single(int channel, int bursts, bit quiet, int level_qdb, int guard = -1);
    int level = amplitude_level();
    tb_burst b;
    for (int k = 0; k < bursts; k++) begin
      b = env.new_burst(channel);
      if (!b.randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime <= 120;
            noise_free == quiet;
            esn0_qdb == level_qdb;
            amplitude inside {[level : level + level / 5]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      if (guard >= 0) begin
        b.guard_symbols = guard;
        if (k > 0) b.lead_symbols = 0;
      end
      env.plan_burst(b, channel);
    end
  endtask

  task clean();
    int channel = pick_channel();
    env.random_channel(channel);
    single(channel, 3, 1, 40);
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
    env.check_sample_count(channel);
  endtask

  task noisy(int level_qdb, int bursts);
    int channel = pick_channel();
    env.random_channel(channel);
    single(channel, bursts, 0, level_qdb);
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
    env.check_sample_count(channel);
  endtask

  task backpressure();
    int channel = pick_channel();
    env.random_channel(channel);
    env.scoreboard.check_latency = 0;
    env.monitor.ready_percent = 30;
    env.monitor.stall_chance = 2;
    env.monitor.stall_cycles = 4000;
    single(channel, 4, 0, 40);
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
    env.require(env.monitor.beats_seen > 0, "no output beats under backpressure");
  endtask

  task back_to_back();
    int channel = pick_channel();
    env.random_channel(channel);
    single(channel, 5, 0, 40, 8);
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
    env.check_sample_count(channel);
  endtask

  task reset_in_traffic();
    int channel = pick_channel();
    tb_burst victim;
    bit [31:0] value;
    env.random_channel(channel);
    single(channel, 2, 0, 40);
    victim = env.plan[channel][1];
    env.configure(channel);
    env.send_plan(channel);

    // Reset halfway through the second burst
    while (env.driver.accepted[channel] < victim.first_index + victim.segment_samples / 2) @(negedge env.vif.clk);
    env.reset_dut($urandom_range(90, 70), 1, channel);

    // Reset values
    env.regs.read_channel(channel, tb_register_bfm::ChCfg, value);
    if (value != 0) tb_log::error($sformatf("CH_CFG after reset is %08h", value));
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value != 0) tb_log::error($sformatf("CH_STATUS after reset is %08h", value));
    env.regs.read_channel(channel, tb_register_bfm::ChOk, value);
    if (value != 0) tb_log::error($sformatf("CH_OK after reset is %0d", value));
    env.regs.read_ok(tb_register_bfm::RegIrqStatus, value);
    if (value != 0) tb_log::error($sformatf("IRQ_STATUS after reset is %08h", value));

    // A good burst afterwards
    single(channel, 1, 0, 40);
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
    env.check_sample_count(channel);
    env.regs.read_channel(channel, tb_register_bfm::ChOk, value);
    if (value != 1) tb_log::error($sformatf("CH_OK after the good burst is %0d", value));
  endtask

  // Every inner rate, RS code and depth on clean bursts. The ten bursts step through the depths
  // in turn, because random depths miss some of the large build's eight.
  task codes();
    int channel = pick_channel();
    tb_burst b;
    env.random_channel(channel);
    for (int inner = 0; inner < 5; inner++) begin
      for (int code = 0; code < 2; code++) begin
        b = env.new_burst(channel);
        if (!b.randomize() with {
              rate == inner;
              rs_code == code;
              depth == 1 + (2 * inner + code) % env.max_depth;
              kprime <= 48;
              noise_free == 1;
              amplitude inside {[400 : 500]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        if (inner == 4 && code == 1) begin
          b.depth = env.max_depth;
          b.fill_payload();
        end
        env.plan_burst(b, channel);
      end
    end
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
  endtask

  // Byte errors up to and beyond t on clean bursts
  task rs_errors();
    int channel = pick_channel();
    tb_burst b;
    env.random_channel(channel);
    for (int k = 0; k < 6; k++) begin
      b = env.new_burst(channel);
      if (!b.randomize() with {
            rate == 0;
            noise_free == 1;
            kprime <= 64;
            amplitude inside {[400 : 500]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      foreach (b.byte_errors[c]) begin
        case (k % 3)
          0: b.byte_errors[c] = $urandom_range(b.t(), 0);
          1: b.byte_errors[c] = b.t();
          default: b.byte_errors[c] = $urandom_range(b.t() + 4, b.t() + 1);
        endcase
      end
      env.plan_burst(b, channel);
    end
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
  endtask

  // Bad CRC and out-of-range fields, each followed at minimum guard by a good burst
  task hdr_fail();
    int channel = pick_channel();
    tb_burst b;
    header_fault_e faults[4] = '{HeaderBadCrc, HeaderBadRate, HeaderBadKprime, HeaderBadDepth};
    env.random_channel(channel);
    foreach (faults[f]) begin
      for (int k = 0; k < 2; k++) begin
        b = env.new_burst(channel);
        if (!b.randomize() with {
              rate == 0;
              noise_free == 1;
              kprime <= 32;
              amplitude inside {[400 : 500]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        b.guard_symbols = 8;
        if (k == 1) b.lead_symbols = 0;
        else b.header_fault = faults[f];
        env.plan_burst(b, channel);
      end
    end
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
  endtask

  // UW, header and payload turned by 0 to 3 quarter turns against the preamble
  task rotation();
    int channel = pick_channel();
    int level = amplitude_level();
    tb_burst b;
    tb_expect e;
    env.random_channel(channel);
    for (int k = 0; k < 8; k++) begin
      b = env.new_burst(channel);
      if (!b.randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime <= 32;
            noise_free == 0;
            esn0_qdb == 40;
            amplitude inside {[level : level + level / 8]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.uw_rotation = k % 4;
      env.plan_burst(b, channel);
    end
    env.configure(channel);
    while (env.plan[channel].size() != 0) begin
      b = env.plan[channel].pop_front();
      e = env.send(b);
      e.rotation = b.uw_rotation;
    end
    env.send_gap(channel, 48);
    env.wait_done();
    for (int k = 0; k < 4; k++) env.require(env.scoreboard.rotations_seen[k] == 2, $sformatf("rotation %0d seen %0d times", k, env.scoreboard.rotations_seen[k]));
  endtask

  // Frequency offsets on both edges of the acquisition range
  task freq_edge();
    int channel = pick_channel();
    tb_burst b;
    env.random_channel(channel);
    for (int k = 0; k < 4; k++) begin
      b = env.new_burst(channel);
      if (!b.randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime <= 32;
            noise_free == 0;
            esn0_qdb == 40;
            amplitude inside {[400 : 480]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.freq_micro = (k % 2 == 0) ? b.freq_limit_micro : -b.freq_limit_micro;
      env.plan_burst(b, channel);
    end
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
  endtask

  // Carrier lost in mid-payload, then a good burst
  task truncated();
    int channel = pick_channel();
    tb_burst b;
    env.random_channel(channel);
    for (int k = 0; k < 2; k++) begin
      b = env.new_burst(channel);
      if (!b.randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime >= 150;
            noise_free == 0;
            esn0_qdb == 40;
            amplitude inside {[400 : 480]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      b.guard_symbols = 8;
      if (k == 0) b.carrier_drop_symbol = PreambleSymbols + UwSymbols + HeaderSymbols + 400;
      else b.lead_symbols = 0;
      env.plan_burst(b, channel);
    end
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
  endtask

  // Every channel busy with random codes at once
  task multichannel();
    tb_burst b;
    int level;
    for (int c = 0; c < env.channels; c++) begin
      env.random_channel(c);
      level = amplitude_level();
      for (int k = 0; k < 2; k++) begin
        b = env.new_burst(c);
        if (!b.randomize() with {
              kprime <= 40;
              depth <= 2;
              noise_free == 0;
              esn0_qdb inside {[40 : 60]};
              amplitude inside {[level : level + level / 8]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        env.plan_burst(b, c);
      end
      env.configure(c);
    end
    env.driver.min_gap = 8 * env.channels;
    env.driver.max_gap = 12 * env.channels;
    for (int c = 0; c < env.channels; c++) env.send_plan(c);
    env.wait_done();
    for (int c = 0; c < env.channels; c++) env.check_sample_count(c);
  endtask

  // Every channel ends a burst on the same cycle
  task same_cycle();
    tb_burst b;
    longint span;
    longint longest = 0;
    bit [31:0] words[$];
    for (int c = 0; c < env.channels; c++) begin
      env.random_channel(c);
      b = env.new_burst(c);
      if (!b.randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime inside {[20 : 60]};
            noise_free == 1;
            amplitude inside {[300 : 600]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      env.plan_burst(b, c);
      env.configure(c);
    end

    // Every channel gets one sample per round, so equal last-sample indices end together
    for (int c = 0; c < env.channels; c++) begin
      b = env.plan[c][0];
      b.transmit();
      span = 4 * (b.lead_symbols + b.num_symbols());
      if (span > longest) longest = span;
    end
    for (int c = 0; c < env.channels; c++) begin
      b = env.plan[c][0];
      b.lead_symbols += (longest - 4 * (b.lead_symbols + b.num_symbols())) / 4;
      b.timing_step = 2048;
    end
    env.driver.min_gap = 9 * env.channels;
    env.driver.max_gap = 9 * env.channels;
    for (int c = 0; c < env.channels; c++) env.send_plan(c);
    env.wait_done();
  endtask

  // Scheduled windows admit only the bursts detected inside them
  task windows();
    int channel = pick_channel();
    tb_burst b[3];
    longint start;
    bit [31:0] detections;
    env.random_channel(channel);
    for (int k = 0; k < 3; k++) begin
      b[k] = env.new_burst(channel);
      if (!b[k].randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime <= 24;
            noise_free == 1;
            amplitude inside {[400 : 480]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      env.plan_burst(b[k], channel);
    end
    b[0].guard_symbols = 40;
    b[1].lead_symbols = 64;
    env.configure(channel, 0);
    void'(env.plan[channel].pop_front());
    void'(env.plan[channel].pop_front());
    void'(env.plan[channel].pop_front());

    // Burst 0 falls before the first window, burst 1 inside it, burst 2 inside the queued one
    start = env.driver.queued[channel];
    void'(env.send(b[0], 0));
    env.regs.sw_window(channel, start + b[0].segment_samples, b[1].lead_symbols + 40);
    void'(env.send(b[1]));
    env.regs.sw_window(channel, b[1].first_index + b[1].segment_samples, b[2].lead_symbols + 40);
    void'(env.send(b[2]));
    env.send_gap(channel, 48);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, detections);
    if (detections != 2) tb_log::error($sformatf("CH_DETECT %0d after two bursts in windows", detections));
    env.regs.read_channel(channel, tb_register_bfm::ChWinDiscard, detections);
    if (detections != 0) tb_log::error($sformatf("CH_WIN_DISCARD %0d", detections));
  endtask

  // No detection after the last window has closed or after CANCEL, then a free-running window
  // shows that the same channel still detects
  task window_close();
    int channel = pick_channel();
    tb_burst b[4];
    longint start;
    bit [31:0] value;
    env.random_channel(channel);
    for (int k = 0; k < 4; k++) begin
      b[k] = env.new_burst(channel);
      if (!b[k].randomize() with {
            rate == 0;
            rs_code == 0;
            depth == 1;
            kprime <= 24;
            noise_free == 1;
            amplitude inside {[400 : 480]};
          }) begin
        env.fail_now("burst randomize failed");
      end
      env.plan_burst(b[k], channel);
    end
    b[0].guard_symbols = 40;
    env.configure(channel, 0);
    env.plan[channel].delete();

    // Burst 0 inside a scheduled window, burst 1 after its close
    start = env.driver.queued[channel];
    env.regs.sw_window(channel, start, b[0].lead_symbols + 40);
    void'(env.send(b[0]));
    void'(env.send(b[1], 0));
    env.send_gap(channel, 48);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, value);
    if (value != 1) tb_log::error($sformatf("CH_DETECT %0d after the window closed", value));

    // A free-running window armed and cancelled
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    env.regs.write_ok(tb_register_bfm::channel_address(channel, tb_register_bfm::ChWinCmd), 32'h2);
    void'(env.send(b[2], 0));
    env.send_gap(channel, 48);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, value);
    if (value != 1) tb_log::error($sformatf("CH_DETECT %0d after CANCEL", value));

    // A new free-running window
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    void'(env.send(b[3]));
    env.send_gap(channel, 48);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, value);
    if (value != 2) tb_log::error($sformatf("CH_DETECT %0d after a burst in a free-running window", value));
  endtask
  `include "tb_tests_window_race.svh"
  `include "tb_tests_holdoff.svh"

  // PPS edges land in the latch as the count of samples at E + 1
  task pps();
    int channel = pick_channel();
    longint expected[];
    longint latched[];
    longint edge_cycle;
    bit [31:0] value;
    env.random_channel(channel);
    single(channel, 1, 0, 40);
    env.configure(channel);
    env.send_plan(channel);
    expected = new[env.channels];
    for (int pulse = 0; pulse < 3; pulse++) begin
      repeat ($urandom_range(20000, 5000)) @(negedge env.vif.clk);
      #3;
      env.vif.pps = 1;

      // First pulse that samples the pulse high, then one more
      @(posedge env.vif.clk);
      edge_cycle = tb_log::cycle();
      @(posedge env.vif.clk);
      #1;
      foreach (expected[c]) expected[c] = env.driver.accepted[c];
      repeat ($urandom_range(40, 5)) @(negedge env.vif.clk);
      env.vif.pps = 0;
      repeat (20) @(negedge env.vif.clk);
      env.regs.sw_pps_latch(env.channels, latched);
      foreach (latched[c]) begin
        if (latched[c] != expected[c]) tb_log::error($sformatf("PPS pulse %0d: channel %0d latched %0d, expected %0d", pulse, c, latched[c], expected[c]));
      end
      env.regs.read_ok(tb_register_bfm::RegPpsCount, value);
      if (value != pulse + 1) tb_log::error($sformatf("PPS_COUNT %0d after %0d edges", value, pulse + 1));
    end
    env.wait_done();
  endtask

  // Disable during a burst, then re-enable for a good burst
  task disable_channel();
    int channel = pick_channel();
    tb_burst victim;
    bit [31:0] value;
    int cycles = 0;
    env.random_channel(channel);
    single(channel, 1, 1, 40);
    victim = env.plan[channel][0];
    env.configure(channel);
    void'(env.send(victim, 0));
    env.plan[channel].delete();

    // Past the header, so the burst ends as truncated
    while (env.driver.accepted[channel] < victim.first_index + 4 * (victim.lead_symbols + 420)) @(negedge env.vif.clk);
    begin
      tb_expect e = tb_model::predict(victim);
      e.status = StatusTruncated;
      e.byte_count = 0;
      e.check_esn0 = 0;
      e.check_latency = 0;
      e.bytes.delete();
      foreach (e.corrected[c]) e.corrected[c] = 0;
      env.scoreboard.expect_report(e);
    end
    env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0, 0);
    do begin
      env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
      cycles += 10;
    end while (value[1:0] != 0 && cycles < 50000);
    if (value[1:0] != 0) tb_log::error("channel never went idle after disable");
    env.wait_done();

    single(channel, 1, 1, 40);
    env.regs.write_ok(tb_register_bfm::channel_address(channel, tb_register_bfm::ChWinCmd), 32'h2);
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
  endtask

  // TOA spread against the bound at 6 and 10 dB
  task toa_rms();
    int channel = pick_channel();
    int count = 64;
    tb_burst b;
    int level = amplitude_level();
    real rms;
    real bound;
    int esn0_list[2] = '{24, 40};
    void'($value$plusargs("bursts=%d", count));
    env.random_channel(channel);
    foreach (esn0_list[s]) begin
      for (int k = 0; k < count; k++) begin
        b = env.new_burst(channel);
        if (!b.randomize() with {
              rate == 0;
              rs_code == 1;
              depth == 1;
              kprime <= 8;
              noise_free == 0;
              esn0_qdb == esn0_list[s];
              amplitude inside {[level : level + level / 8]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        env.plan_burst(b, channel);
      end
    end
    env.configure(channel);
    env.send_plan(channel);
    env.wait_done();
    foreach (esn0_list[s]) begin
      rms = env.scoreboard.toa_rms(esn0_list[s]);
      bound = 1.5 * 64.0 * $sqrt(tb_model::toa_mcrb(esn0_list[s] / 4.0));
      env.require(rms >= 0.0, $sformatf("no TOA measured at %0.2f dB", esn0_list[s] / 4.0));
      if (rms > bound) tb_log::error($sformatf("TOA RMS %0.3f at %0.2f dB above 1.5 MCRB %0.3f", rms, esn0_list[s] / 4.0, bound));
    end
  endtask

  // Every channel at 512 ksym/s in real time, bursts at minimum guard, nothing dropped
  task full_load();
    tb_burst b;
    int level;
    bit [31:0] dropped;
    for (int c = 0; c < env.channels; c++) begin
      env.set_channel(c, 512000, $urandom_range(3, 0), 16);
      level = amplitude_level();
      for (int k = 0; k < 3; k++) begin
        b = env.new_burst(c);
        if (!b.randomize() with {
              kprime <= 24;
              depth == 1;
              noise_free == 0;
              esn0_qdb == 48;
              amplitude inside {[level : level + level / 8]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        b.guard_symbols = 8;
        if (k > 0) b.lead_symbols = 0;
        env.plan_burst(b, c);
      end
      env.configure(c);
    end

    // 575 MHz over 2.048 Msample/s
    env.driver.min_gap = 280;
    env.driver.max_gap = 281;
    for (int c = 0; c < env.channels; c++) env.send_plan(c);
    env.wait_done();
    for (int c = 0; c < env.channels; c++) begin
      env.regs.read_channel(c, tb_register_bfm::ChDropped, dropped);
      if (dropped != 0) tb_log::error($sformatf("channel %0d dropped %0d samples", c, dropped));
      env.check_sample_count(c);
    end
  endtask

  // Identification, unmapped addresses and read-only writes
  task registers();
    bit [31:0] value;
    bit [1:0] response;
    bit [15:0] command;
    int channel;
    env.regs.read_ok(tb_register_bfm::RegId, value);
    if (value != 32'h53574244) tb_log::error($sformatf("ID %08h", value));
    env.regs.read_ok(tb_register_bfm::RegBuild, value);
    if (value[7:0] != env.channels || value[11:8] != env.max_depth || value[31:16] != 1) tb_log::error($sformatf("BUILD %08h", value));
    env.regs.read(16'h1000 + 16'(env.channels * 'h80), value, response);
    if (response != 2'b10) tb_log::error($sformatf("read past the last channel answered %0d", response));
    env.regs.write(16'h0020, 32'hFFFF_FFFF, response);
    if (response != 2'b10) tb_log::error($sformatf("write to an unmapped address answered %0d", response));
    env.regs.write(tb_register_bfm::RegId, 32'h0, response);
    if (response != 2'b00) tb_log::error($sformatf("write to ID answered %0d", response));
    env.regs.read_ok(tb_register_bfm::RegId, value);
    if (value != 32'h53574244) tb_log::error($sformatf("ID after a write %08h", value));
    env.regs.read(16'h0006, value, response);
    if (response != 2'b10) tb_log::error($sformatf("unaligned read answered %0d", response));

    // Window sets: two arms fill them, a third is refused, ARM with CANCEL leaves one
    channel = pick_channel();
    command = tb_register_bfm::channel_address(channel, tb_register_bfm::ChWinCmd);
    env.regs.sw_window(channel, 48'h7000_0000_0000, 100);
    env.regs.sw_window(channel, 48'h7000_0001_0000, 100);
    env.regs.write(command, 32'h1, response);
    if (response != 2'b10) tb_log::error($sformatf("ARM with both sets full answered %0d", response));
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b11) tb_log::error($sformatf("CH_STATUS %08h with both window sets full", value));
    env.regs.write_ok(command, 32'h3);
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b01) tb_log::error($sformatf("CH_STATUS %08h after ARM with CANCEL", value));
    env.regs.read_channel(channel, tb_register_bfm::ChWinCmd, value);
    if (value != 0) tb_log::error($sformatf("CH_WIN_CMD reads %08h", value));
    env.regs.write_ok(command, 32'h2);
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b00) tb_log::error($sformatf("CH_STATUS %08h after CANCEL", value));
    clean();
  endtask

  `include "tb_tests_regs.svh"

endclass
