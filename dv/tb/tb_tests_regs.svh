// Register, PPS, interrupt, reset and disable tests as station firmware drives them

  localparam bit [31:0] IrqReport = 32'h1;
  localparam bit [31:0] IrqWindow = 32'h2;
  localparam bit [31:0] IrqDrop = 32'h4;
  localparam bit [31:0] IrqPps = 32'h8;
  localparam bit [31:0] IrqAll = 32'hF;

  localparam int ModeIdle = 0;
  localparam int ModeSearch = 1;
  localparam int ModeAcquire = 2;
  localparam int ModeTrack = 3;

  // Register values the tests expect, by address
  bit [31:0] model[int];
  int unsigned counts[string];
  int refused_enables;

  // Helpers

  function tb_burst quiet_burst(int channel, int kprime_low, int kprime_high);
    tb_burst b = env.new_burst(channel);
    if (!b.randomize() with {
          rate == 0;
          rs_code == 0;
          depth == 1;
          kprime inside {[kprime_low : kprime_high]};
          noise_free == 1;
          amplitude inside {[400 : 480]};
        }) begin
      env.fail_now("burst randomize failed");
    end
    env.plan_burst(b, channel);
    return b;
  endfunction

  // A burst cut short past its header reports its header fields and TOA only
  function void expect_truncated(tb_burst b);
    tb_expect e = env.send(b, 0);
    e.status = StatusTruncated;
    e.byte_count = 0;
    e.check_esn0 = 0;
    e.check_latency = 0;
    e.bytes.delete();
    foreach (e.corrected[c]) e.corrected[c] = 0;
    env.scoreboard.expect_report(e);
  endfunction

  // Sets the threshold from the planned bursts and leaves sending to the test
  task setup_channel(int channel);
    env.regs.sw_threshold(channel, env.threshold(channel));
    env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0);
    env.plan[channel].delete();
  endtask

  task expect_value(bit [15:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    env.regs.read_ok(address, value);
    if (value != expected) tb_log::error($sformatf("%s reads %08h, expected %08h", what, value, expected));
  endtask

  task expect_irq(bit level, string when);
    repeat (3) @(negedge env.vif.clk);
    if (env.vif.irq !== level) tb_log::error($sformatf("irq_o is %b %s", env.vif.irq, when));
  endtask

  task read_counters(int channel);
    bit [31:0] value;
    counts.delete();
    foreach (tb_register_bfm::map[r]) begin
      if (!tb_register_bfm::map[r].per_channel || tb_register_bfm::map[r].access != AccessRo) continue;
      if (tb_register_bfm::map[r].offset < tb_register_bfm::ChOk) continue;
      env.regs.read_channel(channel, tb_register_bfm::map[r].offset, value);
      counts[tb_register_bfm::map[r].name] = value;
    end
    if (counts.size() != 9) tb_log::error($sformatf("the register header lists %0d channel counters", counts.size()));
  endtask

  task check_counter(string name, int unsigned expected, string when);
    if (!counts.exists(name)) tb_log::error({name, " missing from the register header"});
    else if (counts[name] != expected) tb_log::error($sformatf("%s is %0d %s, expected %0d", name, counts[name], when, expected));
  endtask

  // Every other channel must still show its reset counts
  task check_quiet_channels(int busy[$]);
    for (int c = 0; c < env.channels; c++) begin
      if (c inside {busy}) continue;
      read_counters(c);
      foreach (counts[name]) begin
        if (counts[name] != 0) tb_log::error($sformatf("channel %0d %s is %0d", c, name, counts[name]));
      end
    end
  endtask

  task read_mode(int channel, output int mode, output bit [31:0] status);
    bit [31:0] cfg;
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, status);
    env.regs.read_channel(channel, tb_register_bfm::ChCfg, cfg);
    mode = status[1:0];
    if (!cfg[0] && mode != ModeIdle && !status[2]) begin
      tb_log::error($sformatf("channel %0d in mode %0d with ENABLE clear but no disable pending", channel, mode));
    end
    if (mode == ModeIdle && status[2]) tb_log::error($sformatf("channel %0d idle with a disable pending", channel));
  endtask

  task wait_idle(int channel);
    int mode;
    bit [31:0] status;
    for (int polls = 0; polls < 5000; polls++) begin
      read_mode(channel, mode, status);
      if (mode == ModeIdle) return;
    end
    tb_log::error($sformatf("channel %0d never went idle after the disable", channel));
  endtask

  task wait_mode(int channel, int wanted, longint last_index, output bit reached);
    int mode;
    bit [31:0] status;
    reached = 0;
    while (env.driver.accepted[channel] < last_index) begin
      read_mode(channel, mode, status);
      if (mode == wanted) begin
        reached = 1;
        return;
      end
    end
  endtask

  task wait_samples(int channel, longint index);
    while (env.driver.accepted[channel] < index) @(negedge env.vif.clk);
  endtask

  // Waits until the driver has sent everything queued for the channel and the cursor has caught up
  task wait_sent(int channel);
    while (env.driver.queue[channel].size() != 0) #1000;
    #20000;
  endtask

  // Raises pps_i at a negedge and returns every channel's count at E + 1
  task pps_edge(output longint expected[]);
    @(negedge env.vif.clk);
    #3;
    env.vif.pps = 1;
    @(posedge env.vif.clk);
    @(posedge env.vif.clk);
    #1;
    expected = new[env.channels];
    foreach (expected[c]) expected[c] = env.driver.accepted[c];
    repeat ($urandom_range(40, 5)) @(negedge env.vif.clk);
    env.vif.pps = 0;
    repeat (4) @(negedge env.vif.clk);
  endtask

  task check_pps_latch(longint expected[], string when);
    longint latched[];
    env.regs.sw_pps_latch(env.channels, latched);
    foreach (latched[c]) begin
      if (latched[c] != expected[c]) tb_log::error($sformatf("%s: channel %0d latched %0d, expected %0d", when, c, latched[c], expected[c]));
    end
  endtask

  function tb_report last_report(int channel);
    for (int k = env.scoreboard.history.size() - 1; k >= 0; k--) begin
      if (env.scoreboard.history[k].channel() == channel) return env.scoreboard.history[k];
    end
    return null;
  endfunction

  // Station firmware

  // The calls of the station firmware: a scheduled slot, a burst outside any window, a
  // free-running window and a PPS edge inside its burst
  task firmware();
    int channel = pick_channel();
    tb_burst slot;
    tb_burst outside;
    tb_burst running;
    longint open_at;
    int unsigned len_sym;
    longint expected[];
    longint edge_index;
    longint earlier;
    longint later;
    longint count;
    real elapsed_reported;
    real elapsed_true;
    bit [31:0] value;
    tb_report report;

    env.set_channel(channel, 256000, 1, 16);
    slot = quiet_burst(channel, 8, 60);
    outside = quiet_burst(channel, 8, 60);
    running = quiet_burst(channel, 100, 120);
    env.regs.sw_threshold(channel, env.threshold(channel));
    env.plan[channel].delete();
    env.regs.sw_irq_enable(IrqAll);
    env.regs.sw_chan_cfg(channel, 256000, 1, 0.125);

    // Scheduled slot that closes with the first burst's segment
    slot.transmit();
    open_at = env.driver.queued[channel];
    len_sym = slot.lead_symbols + slot.num_symbols() + slot.guard_symbols;
    env.regs.sw_window(channel, open_at, len_sym);
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b01) tb_log::error($sformatf("CH_STATUS %08h after arming the slot", value));
    void'(env.send(slot));
    void'(env.send(outside, 0));
    env.send_gap(channel, 64);
    wait_sent(channel);
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b00) tb_log::error($sformatf("CH_STATUS %08h after the slot closed", value));

    // Free-running window with a PPS edge somewhere in its burst
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    void'(env.send(running));
    env.send_gap(channel, 48);
    edge_index = running.first_index + 4 * (running.lead_symbols + $urandom_range(running.num_symbols() - 1, 0));
    wait_samples(channel, edge_index);
    pps_edge(expected);
    check_pps_latch(expected, "PPS edge in a burst");
    expect_value(tb_register_bfm::RegPpsCount, 1, "PPS_COUNT");

    // Sample count read low word first while samples arrive
    earlier = env.driver.accepted[channel];
    env.regs.read_count(channel, tb_register_bfm::ChSampleCountLo, count);
    later = env.driver.accepted[channel];
    if (count < earlier || count > later) tb_log::error($sformatf("sample count %0d read between %0d and %0d", count, earlier, later));
    env.wait_done();

    // TOA against the latch, both counted in samples of the channel
    report = last_report(channel);
    if (report == null || report.status() != StatusOk) begin
      tb_log::error("no ok report for the burst with the PPS edge");
    end else begin
      elapsed_reported = report.toa() / 16.0 - expected[channel];
      elapsed_true = running.toa_true / 16.0 - expected[channel];
      tb_log::note($sformatf("PPS edge at sample %0d, UW end %0.3f samples later, reported %0.3f", expected[channel],
                             elapsed_true, elapsed_reported));
      if (elapsed_reported - elapsed_true > 1.0 || elapsed_true - elapsed_reported > 1.0) begin
        tb_log::error($sformatf("TOA less the PPS latch is %0.3f samples, expected %0.3f", elapsed_reported, elapsed_true));
      end
    end

    // Counters and interrupt
    read_counters(channel);
    check_counter("CH_OK", 2, "after the slot and the free-running burst");
    check_counter("CH_DETECT", 2, "with one burst outside any window");
    check_counter("CH_WIN_DISCARD", 0, "");
    expect_value(tb_register_bfm::RegIrqStatus, IrqReport | IrqPps, "IRQ_STATUS");
    expect_irq(1, "with REPORT and PPS enabled and set");
    env.regs.sw_irq_clear(IrqAll);
    expect_irq(0, "after clearing every status bit");
    expect_value(tb_register_bfm::RegIrqStatus, 0, "IRQ_STATUS after the clear");
    env.regs.sw_window_cancel(channel);
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b00) tb_log::error($sformatf("CH_STATUS %08h after CANCEL", value));
    env.check_sample_count(channel);
  endtask

  // Register map

  function void reset_model();
    int address;
    model.delete();
    foreach (tb_register_bfm::map[r]) begin
      for (int c = 0; c < (tb_register_bfm::map[r].per_channel ? env.channels : 1); c++) begin
        address = tb_register_bfm::map[r].per_channel ? tb_register_bfm::channel_address(c, tb_register_bfm::map[r].offset) :
            tb_register_bfm::map[r].offset;
        model[address] = tb_register_bfm::map[r].reset;
      end
    end
  endfunction

  // Reads every register of the map and compares the bits the model knows
  task check_map(string when);
    bit [31:0] value;
    bit [31:0] mask;
    bit [31:0] expected;
    int address;
    foreach (tb_register_bfm::map[r]) begin
      for (int c = 0; c < (tb_register_bfm::map[r].per_channel ? env.channels : 1); c++) begin
        if (tb_register_bfm::map[r].per_channel) begin
          address = tb_register_bfm::channel_address(c, tb_register_bfm::map[r].offset);
        end else begin
          address = tb_register_bfm::map[r].offset;
        end
        env.regs.read_ok(address, value);
        mask = tb_register_bfm::map[r].reset_mask;
        expected = model[address];
        if (tb_register_bfm::map[r].offset == tb_register_bfm::ChSampleCountLo && tb_register_bfm::map[r].per_channel) begin
          expected = env.driver.accepted[c][31:0];
        end
        if (address == tb_register_bfm::RegBuild) begin
          if (sw_build_channels(value) != env.channels || sw_build_depth(value) != env.max_depth ||
              sw_build_version(value) != 1) begin
            tb_log::error($sformatf("BUILD %08h %s", value, when));
          end
        end
        if ((value & mask) != (expected & mask)) begin
          tb_log::error($sformatf("%s of channel %0d at 0x%04h reads %08h %s, expected %08h", tb_register_bfm::map[r].name,
                                  tb_register_bfm::map[r].per_channel ? c : -1, address, value, when, expected & mask));
        end
      end
    end
  endtask

  function bit mapped(int address);
    int offset;
    foreach (tb_register_bfm::map[r]) begin
      if (!tb_register_bfm::map[r].per_channel && address == tb_register_bfm::map[r].offset) return 1;
    end
    if (address < 'h1000 || address >= 'h1000 + 'h80 * env.channels) return 0;
    offset = (address - 'h1000) % 'h80;
    foreach (tb_register_bfm::map[r]) begin
      if (tb_register_bfm::map[r].per_channel && offset == tb_register_bfm::map[r].offset) return 1;
    end
    return 0;
  endfunction

  function void unmapped_addresses(ref int addresses[$]);
    int last = env.channels - 1;
    for (int a = 0; a < 'h100; a += 4) if (!mapped(a)) addresses.push_back(a);
    addresses.push_back('h200);
    addresses.push_back('h800);
    addresses.push_back('hFFC);
    for (int c = 0; c < env.channels; c++) begin
      addresses.push_back('h1000 + 'h80 * c + 'h54);
      addresses.push_back('h1000 + 'h80 * c + 'h7C);
    end
    for (int a = 'h54; a < 'h80; a += 4) addresses.push_back('h1000 + 'h80 * last + a);
    for (int c = env.channels; c < 480; c += (c < 40 ? 1 : 37)) begin
      addresses.push_back('h1000 + 'h80 * c + tb_register_bfm::ChCfg);
      addresses.push_back('h1000 + 'h80 * c + tb_register_bfm::ChWinCmd);
      addresses.push_back('h1000 + 'h80 * c + tb_register_bfm::ChSymRate);
    end
    addresses.push_back('hFFFC);
    foreach (tb_register_bfm::map[r]) begin
      for (int low = 1; low < 4; low++) begin
        if (tb_register_bfm::map[r].per_channel) begin
          addresses.push_back(tb_register_bfm::channel_address(0, tb_register_bfm::map[r].offset) + low);
          addresses.push_back(tb_register_bfm::channel_address(last, tb_register_bfm::map[r].offset) + low);
        end else begin
          addresses.push_back(tb_register_bfm::map[r].offset + low);
        end
      end
    end
  endfunction

  task reg_map();
    int addresses[$];
    int address;
    bit [31:0] value;
    bit [31:0] old_value;
    bit [1:0] response;
    bit together;
    int channel;
    int stray;
    longint expected[];
    bit [31:0] words[$];

    // Reset values
    reset_model();
    check_map("after reset");

    // Unmapped and unaligned addresses answer SLVERR and change nothing
    unmapped_addresses(addresses);
    foreach (addresses[k]) begin
      env.regs.write(16'(addresses[k]), 32'hFFFF_FFFF, response);
      if (response != 2'b10) tb_log::error($sformatf("write to unmapped 0x%04h answered %0d", addresses[k], response));
      env.regs.read(16'(addresses[k]), value, response);
      if (response != 2'b10) tb_log::error($sformatf("read of unmapped 0x%04h answered %0d", addresses[k], response));
    end
    tb_log::note($sformatf("%0d unmapped addresses written and read", addresses.size()));
    check_map("after writes to unmapped addresses");

    // Read-only registers ignore writes and answer OKAY, and so does a clear of no set bit
    foreach (tb_register_bfm::map[r]) begin
      if (!(tb_register_bfm::map[r].access inside {AccessRo, AccessW1c})) continue;
      for (int c = 0; c < (tb_register_bfm::map[r].per_channel ? env.channels : 1); c++) begin
        address = tb_register_bfm::map[r].per_channel ? tb_register_bfm::channel_address(c, tb_register_bfm::map[r].offset) :
            tb_register_bfm::map[r].offset;
        env.regs.write_ok(16'(address), $urandom);
      end
    end
    check_map("after writes to read-only registers");

    // Read-write registers hold their fields, every channel its own
    for (int round = 0; round < 2; round++) begin
      foreach (tb_register_bfm::map[r]) begin
        if (tb_register_bfm::map[r].access != AccessRw) continue;
        for (int c = 0; c < (tb_register_bfm::map[r].per_channel ? env.channels : 1); c++) begin
          address = tb_register_bfm::map[r].per_channel ? tb_register_bfm::channel_address(c, tb_register_bfm::map[r].offset) :
              tb_register_bfm::map[r].offset;
          value = (round == 0) ? $urandom : ~model[address];
          if (address == tb_register_bfm::RegIrqEnable) value = 0;

          // ENABLE stays clear here, and ACQ_RANGE stays inside its 1 to 32 bins
          if (tb_register_bfm::map[r].per_channel && tb_register_bfm::map[r].offset == tb_register_bfm::ChCfg) begin
            value[0] = 0;
            value[13:8] = 6'($urandom_range(32, 1));
          end
          env.regs.write_ok(16'(address), value);
          model[address] = value & tb_register_bfm::map[r].writable;
        end
      end
      check_map($sformatf("after read-write pattern %0d", round));
    end
    env.regs.write_ok(tb_register_bfm::RegIrqEnable, 32'hFFFF_FFFF);
    expect_value(tb_register_bfm::RegIrqEnable, IrqAll, "IRQ_ENABLE with every bit written");
    env.regs.sw_irq_enable(0);
    model[tb_register_bfm::RegIrqEnable] = 0;

    // A read and a write accepted together return the old value
    channel = pick_channel();
    foreach (tb_register_bfm::map[r]) begin
      if (tb_register_bfm::map[r].access != AccessRw) continue;
      address = tb_register_bfm::map[r].per_channel ? tb_register_bfm::channel_address(channel, tb_register_bfm::map[r].offset) :
          tb_register_bfm::map[r].offset;
      value = $urandom;
      if (address == tb_register_bfm::RegIrqEnable) value = 0;
      if (tb_register_bfm::map[r].per_channel && tb_register_bfm::map[r].offset == tb_register_bfm::ChCfg) value = {$urandom_range(32, 1), 8'h30};
      repeat (4) @(negedge env.vif.clk);
      env.regs.write_read_together(16'(address), value, old_value, together);
      if (!together) tb_log::error($sformatf("write and read of 0x%04h were not accepted in one cycle", address));
      if (old_value != model[address]) begin
        tb_log::error($sformatf("%s read with a write in the same cycle gave %08h, expected the old %08h",
                                tb_register_bfm::map[r].name, old_value, model[address]));
      end
      model[address] = value & tb_register_bfm::map[r].writable;
      expect_value(16'(address), model[address], {tb_register_bfm::map[r].name, " after the write"});
    end

    // Samples on every channel and on channel numbers past the last
    stray = 0;
    for (int c = 0; c < 32; c++) begin
      words.delete();
      tb_channel::render_gap($urandom_range(60, 20), 300.0, {$urandom, $urandom}, words);
      if (c >= env.channels) stray += words.size();
      env.driver.push(c, words);
    end
    model[tb_register_bfm::RegStrayCount] = stray;

    // PPS edges with the interrupt masked, then enabled, and a clear that meets a read
    wait_samples(0, 10);
    pps_edge(expected);
    expect_irq(0, "with PPS set but masked");
    expect_value(tb_register_bfm::RegIrqStatus, IrqPps, "IRQ_STATUS after a PPS edge");
    env.regs.write_ok(tb_register_bfm::RegIrqStatus, 0);
    env.regs.write_ok(tb_register_bfm::RegIrqStatus, IrqAll & ~IrqPps);
    expect_value(tb_register_bfm::RegIrqStatus, IrqPps, "IRQ_STATUS after clearing other bits");
    env.regs.sw_irq_enable(IrqAll & ~IrqPps);
    expect_irq(0, "with only other bits enabled");
    env.regs.sw_irq_enable(IrqPps);
    expect_irq(1, "with PPS enabled and set");
    repeat (4) @(negedge env.vif.clk);
    env.regs.write_read_together(tb_register_bfm::RegIrqStatus, IrqPps, old_value, together);
    if (!together) tb_log::error("clear and read of IRQ_STATUS were not accepted in one cycle");
    if (old_value != IrqPps) tb_log::error($sformatf("IRQ_STATUS read with its clear gave %08h", old_value));
    expect_irq(0, "after the PPS bit was cleared");
    expect_value(tb_register_bfm::RegIrqStatus, 0, "IRQ_STATUS after the clear");
    pps_edge(expected);
    expect_irq(1, "after a second PPS edge");
    repeat (4) @(negedge env.vif.clk);
    env.regs.write_read_together(tb_register_bfm::RegPpsCount, 32'hFFFF_FFFF, old_value, together);
    if (!together) tb_log::error("write and read of PPS_COUNT were not accepted in one cycle");
    if (old_value != 2) tb_log::error($sformatf("PPS_COUNT %0d after two edges", old_value));
    env.regs.sw_irq_clear(IrqPps);
    expect_irq(0, "after the second clear");
    env.regs.sw_irq_enable(0);
    model[tb_register_bfm::RegPpsCount] = 2;
    model[tb_register_bfm::RegIrqEnable] = 0;
    for (int c = 0; c < env.channels; c++) model[tb_register_bfm::channel_address(c, tb_register_bfm::ChPpsLatchLo)] = expected[c];
    while (!env.driver.idle()) #1000;
    #1000;
    check_map("after samples and PPS edges");

    // A burst on top, so that the report path is checked as well
    clean();
  endtask

  // Counters and interrupt status

  // One channel steps every counter: ok, rs_fail, hdr_fail, a carrier drop, a UW miss, a noise
  // burst that fails the peak test, a ring overflow followed by a good burst, and a window
  // discarded on arrival
  task counters();
    int channel = pick_channel();
    tb_burst b;
    tb_burst good;
    tb_burst corrupt;
    tb_burst header;
    tb_burst dropped_carrier;
    tb_burst missed;
    tb_burst overflow;
    tb_burst recovered;
    int busy[$];
    int detections;
    bit [31:0] value;
    int min_gap = env.driver.min_gap;
    int max_gap = env.driver.max_gap;
    int noise_level;

    env.random_channel(channel);
    good = quiet_burst(channel, 8, 40);
    corrupt = quiet_burst(channel, 8, 40);
    header = quiet_burst(channel, 8, 40);
    dropped_carrier = quiet_burst(channel, 150, 160);
    missed = quiet_burst(channel, 8, 20);
    overflow = quiet_burst(channel, 150, 160);
    recovered = quiet_burst(channel, 8, 40);
    env.configure(channel);
    env.plan[channel].delete();
    env.regs.sw_irq_enable(IrqAll);
    noise_level = (good.amplitude + corrupt.amplitude) / 2;

    foreach (corrupt.byte_errors[c]) corrupt.byte_errors[c] = corrupt.t() + 2;
    header.header_fault = HeaderBadCrc;
    header.guard_symbols = 8;
    dropped_carrier.carrier_drop_symbol = PreambleSymbols + UwSymbols + HeaderSymbols + 400;
    dropped_carrier.guard_symbols = 8;
    missed.uw_select = 2'(env.uw_select[channel] + 1 + $urandom_range(2, 0));

    void'(env.send(good));
    void'(env.send(corrupt));
    void'(env.send(header));
    void'(env.send(dropped_carrier));
    void'(env.send(missed, 0));

    // White noise above the threshold, then silence longer than an acquisition
    env.send_gap(channel, 300, noise_level);
    env.send_gap(channel, 200);

    // Ring overflow past the header, then samples at the normal rate again and a good burst,
    // whose TOA shows that the sample numbering survived the drop
    expect_truncated(overflow);
    env.send_gap(channel, 64);
    void'(env.send(recovered));
    env.send_gap(channel, 48);
    wait_samples(channel, overflow.first_index + 4 * (overflow.lead_symbols + 420));
    env.driver.min_gap = 0;
    env.driver.max_gap = 0;
    do env.regs.read_channel(channel, tb_register_bfm::ChDropped, value); while (value == 0 && env.driver.queue[channel].size() != 0);
    env.driver.min_gap = min_gap;
    env.driver.max_gap = max_gap;
    if (value == 0) tb_log::error("no sample was dropped at one sample per cycle");
    env.wait_done();

    // A window that has closed before it becomes active
    env.regs.sw_window_cancel(channel);
    env.regs.sw_window(channel, 0, 1);
    env.send_gap(channel, 16);
    wait_sent(channel);
    env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 2'b00) tb_log::error($sformatf("CH_STATUS %08h after a window closed in the past", value));

    // Every counter, and the detections add up
    read_counters(channel);
    check_counter("CH_OK", 2, "");
    check_counter("CH_RS_FAIL", 1, "");
    check_counter("CH_HDR_FAIL", 1, "");
    check_counter("CH_TRUNCATED", 2, "after a carrier drop and an overflow");
    check_counter("CH_UW_MISS", 1, "after a burst with another UW");
    check_counter("CH_WIN_DISCARD", 1, "after a window closed in the past");
    if (counts["CH_PEAK_FAIL"] == 0) tb_log::error("CH_PEAK_FAIL did not step on a noise burst");
    if (counts["CH_DROPPED"] == 0) tb_log::error("CH_DROPPED did not step on an overflow");
    detections = counts["CH_OK"] + counts["CH_RS_FAIL"] + counts["CH_HDR_FAIL"] + counts["CH_TRUNCATED"] +
        counts["CH_UW_MISS"] + counts["CH_PEAK_FAIL"];
    check_counter("CH_DETECT", detections, "against the outcomes of every detection");
    foreach (counts[name]) tb_log::note($sformatf("%s %0d", name, counts[name]));
    busy.push_back(channel);
    check_quiet_channels(busy);

    expect_value(tb_register_bfm::RegIrqStatus, IrqReport | IrqWindow | IrqDrop, "IRQ_STATUS");
    expect_irq(1, "with status bits set and enabled");
    env.regs.sw_irq_enable(IrqPps);
    expect_irq(0, "with only PPS enabled");
    env.regs.sw_irq_clear(IrqReport | IrqWindow | IrqDrop);
    expect_value(tb_register_bfm::RegIrqStatus, 0, "IRQ_STATUS after the clear");
    env.check_sample_count(channel);
  endtask

  // Channel disable

  // Disables at points read from CH_STATUS or counted in samples, one of them with the samples
  // stopped, while another channel keeps decoding. Each point ends in exactly one report or none,
  // an enable written before idle is refused, and the channel then comes back for a good burst.
  task disable_point(int channel, int neighbour, string point);
    tb_burst b;
    tb_burst other;
    bit [31:0] held[$];
    bit reached = 1;
    int disabled_mode;
    string enable_outcome = "not tried";
    int mode;
    bit [31:0] status;
    bit [31:0] cfg;
    int unsigned counts_before[string];
    longint uw_start;
    bit detection_expected = 1;

    b = quiet_burst(channel, 40, 120);
    env.plan[channel].delete();
    other = quiet_burst(neighbour, 8, 60);
    env.plan[neighbour].delete();
    void'(env.send(other));
    read_counters(channel);
    counts_before = counts;

    case (point)
      "search": begin
        detection_expected = 0;
        env.send_gap(channel, 64);
        wait_samples(channel, env.driver.accepted[channel] + 8);
      end
      "acquire": begin
        void'(env.send(b, 0));
        wait_mode(channel, ModeAcquire, b.first_index + 4 * (b.lead_symbols + PreambleSymbols), reached);
      end

      // Acquisition sums 544 samples from D, and the channel first reads acquire at D or later,
      // so acquire seen once that many more samples are in means the FFT result is awaited
      "fft": begin
        void'(env.send(b, 0));
        wait_mode(channel, ModeAcquire, b.first_index + 4 * (b.lead_symbols + PreambleSymbols), reached);
        wait_samples(channel, env.driver.accepted[channel] + 544);
        read_mode(channel, mode, status);
        if (mode != ModeAcquire) tb_log::note($sformatf("the FFT result was back before the disable, mode %0d", mode));
      end
      "track": begin
        void'(env.send(b, 0));
        uw_start = b.first_index + 4 * (b.lead_symbols + PreambleSymbols);
        wait_mode(channel, ModeTrack, uw_start, reached);
        if (env.driver.accepted[channel] >= uw_start - 64) reached = 0;
      end
      "payload", "stopped": begin
        expect_truncated(b);
        wait_samples(channel, b.first_index + 4 * (b.lead_symbols + 420));

        // No further sample reaches the channel until it is idle
        if (point == "stopped") begin
          held = env.driver.queue[channel];
          env.driver.queue[channel].delete();
          #20000;
        end
      end
      "drain": begin
        void'(env.send(b));
        while (b.last_sample_cycle < 0) @(negedge env.vif.clk);
        wait_mode(channel, ModeSearch, b.last_sample_index + 4 * b.guard_symbols, reached);
        if (env.scoreboard.pending[channel].size() == 0) tb_log::note("the report was out before the disable");
      end
      default: env.fail_now({"unknown disable point ", point});
    endcase
    if (!reached) tb_log::error($sformatf("channel %0d: disable point %s not reached", channel, point));

    // Disable, then an enable while the channel is still busy. A channel that reads acquire,
    // track or idle right after that enable was busy when it landed, so the enable must have been
    // refused. One that reads search went idle first and took it, which is legal, so we disable it
    // again.
    env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0, 0);
    read_mode(channel, mode, status);
    disabled_mode = mode;
    if (mode != ModeIdle) begin
      env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0, 1);
      env.regs.read_channel(channel, tb_register_bfm::ChStatus, status);
      env.regs.read_channel(channel, tb_register_bfm::ChCfg, cfg);
      if (status[1:0] == ModeSearch) begin
        enable_outcome = "taken after idle";
        env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0, 0);
      end else begin
        enable_outcome = $sformatf("refused, mode %0d after it", status[1:0]);
        refused_enables++;
        if (cfg[0]) tb_log::error($sformatf("channel %0d: ENABLE taken in mode %0d at point %s", channel, status[1:0], point));
      end
    end
    wait_idle(channel);
    tb_log::note($sformatf("disable at %s: mode %0d after the disable, enable %s", point, disabled_mode, enable_outcome));
    env.regs.read_channel(channel, tb_register_bfm::ChCfg, cfg);
    if (cfg[0]) tb_log::error($sformatf("channel %0d: ENABLE set after the disable at point %s", channel, point));

    // The channel stays idle with its samples counted until firmware enables it again
    foreach (held[k]) env.driver.queue[channel].push_back(held[k]);
    wait_sent(channel);
    read_mode(channel, mode, status);
    if (mode != ModeIdle) tb_log::error($sformatf("channel %0d left idle without an enable, mode %0d", channel, mode));
    env.wait_done();
    read_counters(channel);
    check_counter("CH_DETECT", counts_before["CH_DETECT"] + detection_expected, {"after a disable at ", point});
    check_counter("CH_TRUNCATED", counts_before["CH_TRUNCATED"] + (point == "payload" || point == "stopped"),
                  {"after a disable at ", point});
    check_counter("CH_OK", counts_before["CH_OK"] + (point == "drain"), {"after a disable at ", point});
    check_counter("CH_UW_MISS", counts_before["CH_UW_MISS"], {"after a disable at ", point});
    check_counter("CH_PEAK_FAIL", counts_before["CH_PEAK_FAIL"], {"after a disable at ", point});
    check_counter("CH_HDR_FAIL", counts_before["CH_HDR_FAIL"], {"after a disable at ", point});
    env.check_sample_count(channel);

    // Enable again with a fresh window
    env.regs.sw_window_cancel(channel);
    env.regs.sw_chan_cfg(channel, env.sym_rate[channel], env.uw_select[channel], env.acq_bins[channel] / 128.0, 1);
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    read_mode(channel, mode, status);
    if (mode != ModeSearch) tb_log::error($sformatf("channel %0d in mode %0d after enabling at idle", channel, mode));
  endtask

  task disable_regs();
    int channel = pick_channel();
    int neighbour = (channel + 1 + $urandom_range(env.channels - 2, 0)) % env.channels;
    string points[$] = '{"search", "acquire", "fft", "track", "payload", "stopped", "drain"};
    int busy[$];

    env.random_channel(channel);
    env.random_channel(neighbour);
    void'(quiet_burst(channel, 40, 120));
    setup_channel(channel);
    void'(quiet_burst(neighbour, 8, 60));
    setup_channel(neighbour);
    env.regs.sw_window(channel, tb_register_bfm::FreeRun);
    env.regs.sw_window(neighbour, tb_register_bfm::FreeRun);
    points.shuffle();
    foreach (points[k]) disable_point(channel, neighbour, points[k]);
    if (refused_enables == 0) tb_log::error("no enable could be written while a disable was pending");

    // A good burst after the last re-enable
    void'(quiet_burst(channel, 8, 60));
    env.send_plan(channel);
    env.wait_done();
    read_counters(channel);
    busy.push_back(channel);
    busy.push_back(neighbour);
    check_quiet_channels(busy);
    env.check_sample_count(channel);
    env.check_sample_count(neighbour);
  endtask

  // Hardware reset

  // Reset with bursts on every channel and a report under backpressure. A write, a read and a
  // sample are offered through reset and must be accepted in the first cycle after it.
  task reset_traffic();
    int channel = pick_channel();
    bit [31:0] words[$];
    bit [31:0] read_data;
    bit [1:0] write_response;
    bit [1:0] read_response;
    longint release_cycle;
    longint write_cycle = -1;
    longint read_cycle = -1;
    longint sample_cycle = -1;

    for (int c = 0; c < env.channels; c++) begin
      env.random_channel(c);
      void'(quiet_burst(c, 40, 120));
      setup_channel(c);
      env.regs.sw_window(c, tb_register_bfm::FreeRun);
    end
    env.regs.sw_irq_enable(IrqAll);
    env.scoreboard.check_latency = 0;
    env.driver.min_gap = 8 * env.channels;
    env.driver.max_gap = 12 * env.channels;
    for (int c = 0; c < env.channels; c++) begin
      tb_burst b = quiet_burst(c, 40, 120);
      env.plan[c].delete();
      void'(env.send(b));
    end

    // Wait for a report to be held under backpressure with traffic still running
    env.monitor.ready_percent = 0;
    while (!env.vif.m_tvalid) @(negedge env.vif.clk);
    repeat ($urandom_range(200, 20)) @(negedge env.vif.clk);

    @(negedge env.vif.clk);
    env.vif.rst_n = 0;
    @(posedge env.vif.clk);
    env.driver.flush();
    env.scoreboard.forget_all();
    env.monitor.ready_percent = 100;
    if (env.driver.pending_channel < 0) begin
      words.push_back(32'h0);
      env.driver.push(channel, words);
    end
    repeat (3) @(negedge env.vif.clk);
    fork
      env.regs.write(tb_register_bfm::RegIrqEnable, IrqWindow, write_response);
      env.regs.read(tb_register_bfm::RegId, read_data, read_response);
      begin
        repeat ($urandom_range(60, 20)) @(negedge env.vif.clk);
        env.vif.rst_n = 1;
        release_cycle = tb_log::cycle();
        tb_log::progress();
      end
      begin
        while (write_cycle < 0 || read_cycle < 0 || sample_cycle < 0) begin
          @(posedge env.vif.clk);
          if (!env.vif.rst_n) continue;
          if (env.vif.awvalid && env.vif.awready && write_cycle < 0) write_cycle = tb_log::cycle();
          if (env.vif.arvalid && env.vif.arready && read_cycle < 0) read_cycle = tb_log::cycle();
          if (env.vif.s_tvalid && env.vif.s_tready && sample_cycle < 0) sample_cycle = tb_log::cycle();
        end
      end
    join
    if (write_cycle != release_cycle || read_cycle != release_cycle || sample_cycle != release_cycle) begin
      tb_log::error($sformatf("reset ended at cycle %0d, write accepted at %0d, read at %0d, sample at %0d", release_cycle,
                              write_cycle, read_cycle, sample_cycle));
    end
    if (write_response != 0 || read_response != 0 || read_data != 32'h53574244) begin
      tb_log::error($sformatf("accesses after reset answered %0d and %0d with ID %08h", write_response, read_response,
                              read_data));
    end

    // Every register at its reset value apart from the write just made
    reset_model();
    model[tb_register_bfm::RegIrqEnable] = IrqWindow;
    check_map("after a reset in traffic");
    env.regs.sw_irq_enable(0);
    env.scoreboard.check_latency = 1;

    // A good burst after the reset
    env.driver.min_gap = 24;
    env.driver.max_gap = 48;
    clean();
    for (int c = 0; c < env.channels; c++) env.check_sample_count(c);
  endtask
