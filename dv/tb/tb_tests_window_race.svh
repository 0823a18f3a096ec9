// CANCEL, then ARM with CANCEL, swept across the search step that retires the active window

  // The channel searches silence with samples exactly SampleGap cycles apart, so a register
  // write started a fixed number of cycles after a sample is accepted lands on a fixed cycle of
  // that sample's step. W1 covers [n - 3, n + 1), so the step for sample n retires it. A CANCEL
  // must leave both sets empty, and with ARM the replacing window W2, which runs free, must
  // survive wherever the command lands. Neither counts a discard. With one
  // channel running, delays 30 to 60 apply the command from 12 cycles before the request cycle
  // of that step to 18 cycles after it.
  task window_race();
    localparam int SampleGap = 40;
    localparam int FirstDelay = 30;
    localparam int LastDelay = 60;
    int channel = pick_channel();
    tb_burst b;
    bit [15:0] command;
    bit [31:0] value;
    bit [1:0] response;
    bit [31:0] command_value;
    bit [1:0] expected_sets;
    longint n;
    longint start;

    env.random_channel(channel);
    single(channel, 1, 1, 40);
    b = env.plan[channel][0];
    env.configure(channel, 0);
    env.plan[channel].delete();
    command = tb_register_bfm::channel_address(channel, tb_register_bfm::ChWinCmd);
    env.driver.min_gap = SampleGap;
    env.driver.max_gap = SampleGap;

    for (int pass = 0; pass < 2; pass++) begin
      command_value = (pass == 0) ? 32'h2 : 32'h3;
      expected_sets = (pass == 0) ? 2'b00 : 2'b01;
      for (int delay = FirstDelay; delay <= LastDelay; delay++) begin
        if (env.driver.queue[channel].size() < 64) env.send_gap(channel, 32);

        // W1 closes at n + 1, W2 is staged as free-running
        n = env.driver.accepted[channel] + 12;
        env.regs.sw_window(channel, n - 3, 1);
        env.regs.write_ok(tb_register_bfm::channel_address(channel, tb_register_bfm::ChWinOpenHi), 32'h8000_0000);
        if (env.driver.accepted[channel] >= n - 4) tb_log::error($sformatf("delay %0d: W1 armed too late", delay));

        // Sample n - 1 is accepted, then the command starts delay cycles later
        while (env.driver.accepted[channel] < n) @(negedge env.vif.clk);
        start = tb_log::cycle();
        repeat (delay) @(negedge env.vif.clk);
        env.regs.write(command, command_value, response);
        if (response != 2'b00) tb_log::error($sformatf("command %0h, delay %0d: answered %0d", command_value, delay, response));

        // Well after the step
        while (env.driver.accepted[channel] < n + 4) @(negedge env.vif.clk);
        env.regs.read_channel(channel, tb_register_bfm::ChStatus, value);
        if (value[4:3] != expected_sets) begin
          tb_log::error($sformatf("command %0h, delay %0d (sample n at %0d, command from %0d): CH_STATUS %08h",
                                  command_value, delay, start, start + delay, value));
        end
        env.regs.read_channel(channel, tb_register_bfm::ChWinDiscard, value);
        if (value != 0) tb_log::error($sformatf("command %0h, delay %0d: CH_WIN_DISCARD %0d", command_value, delay, value));
        if (pass == 0 || delay != LastDelay) env.regs.write_ok(command, 32'h2);
      end
    end

    // W2 of the last round catches a burst
    env.driver.min_gap = 24;
    env.driver.max_gap = 48;
    void'(env.send(b));
    env.send_gap(channel, 48);
    env.wait_done();
    env.regs.read_channel(channel, tb_register_bfm::ChDetect, value);
    if (value != 1) tb_log::error($sformatf("CH_DETECT %0d after one burst in W2", value));
    env.regs.read_channel(channel, tb_register_bfm::ChWinDiscard, value);
    if (value != 0) tb_log::error($sformatf("CH_WIN_DISCARD %0d at the end", value));
  endtask
