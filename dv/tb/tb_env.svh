// Test environment

class tb_env;

  virtual tb_dut_if vif;
  int channels;
  int max_depth;
  string test_name;

  tb_sample_driver driver;
  tb_register_bfm regs;
  tb_report_monitor monitor;
  tb_scoreboard scoreboard;

  // Channel configuration as firmware wrote it
  int unsigned sym_rate[32];
  int uw_select[32];
  int acq_bins[32];
  tb_burst plan[32][$];

  longint watchdog_cycles = 150000;
  longint cycle_limit = 20000000;
  int codeword_file;
  int codewords_dumped;
  bit finished;
  string failures[$];

  function new(virtual tb_dut_if vif, int channels, int max_depth, string test_name);
    this.vif = vif;
    this.channels = channels;
    this.max_depth = max_depth;
    this.test_name = test_name;
    driver = new(vif, channels);
    regs = new(vif);
    monitor = new(vif);
    scoreboard = new();
    monitor.scoreboard = scoreboard;
    codeword_file = $fopen("codewords.txt", "w");
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    for (int c = 0; c < 32; c++) begin
      sym_rate[c] = 256000;
      uw_select[c] = 0;
      acq_bins[c] = 16;
    end
  endfunction

  task start();
    vif.rst_n = 0;
    vif.pps = 0;
    regs.idle_pins();
    fork
      driver.run();
      monitor.run();
      monitor.drive_ready();
      watchdog();
    join_none
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    @(negedge vif.clk);
  endtask

  task watchdog();
    forever begin
      #10000;
      if (finished) continue;
      if (tb_log::cycle() > cycle_limit) fail_now($sformatf("cycle limit %0d reached", cycle_limit));
      if ((scoreboard.outstanding() != 0 || !driver.idle()) && tb_log::cycle() - tb_log::last_progress > watchdog_cycles) begin
        fail_now($sformatf("no progress for %0d cycles, %0d reports outstanding", watchdog_cycles,
                           scoreboard.outstanding()));
      end
    end
  endtask

  // Reset with traffic running. The sample held on the bus stays valid through reset.
  task reset_dut(int cycles, bit access_after = 0, int channel = 0);
    bit [31:0] data;
    bit [1:0] response;
    bit [31:0] held[$];
    @(negedge vif.clk);
    vif.rst_n = 0;
    @(posedge vif.clk);
    driver.flush();
    scoreboard.forget_all();

    // Keep a sample waiting so that one arrives in the first cycle after reset
    if (driver.pending_channel < 0) begin
      held.push_back(32'h0);
      driver.push(channel, held);
    end
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
    tb_log::progress();
    if (access_after) begin
      regs.read(tb_register_bfm::RegId, data, response);
      if (response != 0 || data != 32'h53574244) begin
        tb_log::error($sformatf("ID read in the first cycle after reset gave %08h, response %0d", data, response));
      end
    end
  endtask

  // Channel setup

  function void set_channel(int channel, int unsigned rate, int uw, int fft_bins);
    sym_rate[channel] = rate;
    uw_select[channel] = uw;
    acq_bins[channel] = fft_bins;
  endfunction

  function void random_channel(int channel);
    set_channel(channel, $urandom_range(512000, 64000), $urandom_range(3, 0), $urandom_range(32, 4));
  endfunction

  function tb_burst new_burst(int channel);
    tb_burst b = new();
    b.max_depth = max_depth;
    b.freq_limit_micro = acq_bins[channel] * 1000000 / 128;
    return b;
  endfunction

  // Ties a randomized burst to its channel's configuration and queues it for sending
  function void plan_burst(tb_burst b, int channel);
    b.channel = 5'(channel);
    b.sym_rate = sym_rate[channel];
    b.uw_select = 2'(uw_select[channel]);
    plan[channel].push_back(b);
  endfunction

  function int unsigned threshold(int channel);
    real noise = 0.0;
    real preamble = 1e12;
    real sigma;
    // A channel with nothing planned gets the field's full scale, so it never detects
    if (plan[channel].size() == 0) return 32'h00ff_ffff;
    foreach (plan[channel][k]) begin
      sigma = plan[channel][k].noise_free ? 0.0 :
          plan[channel][k].amplitude / $sqrt(10.0 ** (plan[channel][k].esn0_db() / 10.0));
      if (2.0 * sigma ** 2 > noise) noise = 2.0 * sigma ** 2;
      if (2.0 * plan[channel][k].amplitude ** 2 + 2.0 * sigma ** 2 < preamble) begin
        preamble = 2.0 * plan[channel][k].amplitude ** 2 + 2.0 * sigma ** 2;
      end
    end
    if (preamble < 1.6 * noise) tb_log::error($sformatf("channel %0d: amplitudes too far apart for one threshold", channel));
    return int'((noise + preamble) / 2.0);
  endfunction

  task configure(int channel, bit window = 1);
    regs.sw_threshold(channel, threshold(channel));
    regs.sw_chan_cfg(channel, sym_rate[channel], uw_select[channel], acq_bins[channel] / 128.0);
    if (window) regs.sw_window(channel, tb_register_bfm::FreeRun);
  endtask

  // Sending

  function void dump_codewords(tb_burst b);
    int unsigned clean[];
    string line;
    foreach (b.data[c]) begin
      tb_rs::encode(b.t(), b.data[c], clean);
      line = $sformatf("%0d %0d ", b.t(), b.kprime);
      foreach (clean[j]) line = {line, $sformatf("%02h", clean[j])};
      $fdisplay(codeword_file, "%s", line);
      codewords_dumped++;
    end
  endfunction

  function tb_expect send(tb_burst b, bit expected = 1);
    bit [31:0] words[$];
    tb_expect e;
    b.transmit();
    dump_codewords(b);
    tb_channel::render(b, driver.queued[b.channel], words);
    driver.watch[b.channel].push_back(b);
    driver.push(b.channel, words);
    e = tb_model::predict(b);
    b.in_window = expected;
    if (expected) scoreboard.expect_report(e);
    return e;
  endfunction

  function void send_gap(int channel, int symbols, real sigma = 0.0);
    bit [31:0] words[$];
    tb_channel::render_gap(4 * symbols, sigma, {$urandom, $urandom}, words);
    driver.push(channel, words);
  endfunction

  function void send_plan(int channel, int tail_symbols = 48);
    real sigma = 0.0;
    while (plan[channel].size() != 0) begin
      tb_burst b = plan[channel].pop_front();
      void'(send(b));
      sigma = b.noise_free ? 0.0 : b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
    end
    send_gap(channel, tail_symbols, sigma);
  endfunction

  // Waits for every queued sample and expected report, then for stray reports
  task wait_done(int drain_cycles = 3000);
    while (!driver.idle() || scoreboard.outstanding() != 0) #1000;
    #(10 * drain_cycles);
  endtask

  task check_sample_count(int channel);
    longint count;
    regs.read_count(channel, tb_register_bfm::ChSampleCountLo, count);
    if (count != driver.accepted[channel]) begin
      tb_log::error($sformatf("channel %0d sample count %0d, %0d accepted", channel, count, driver.accepted[channel]));
    end
  endtask

  // Verdict

  function void require(bit condition, string what);
    if (!condition) failures.push_back(what);
  endfunction

  function void fail_now(string reason);
    failures.push_back(reason);
    finish();
    $finish;
  endfunction

  function void finish();
    string reason;
    if (finished) return;
    finished = 1;
    $fclose(codeword_file);
    require(scoreboard.compared == scoreboard.expected_total - scoreboard.outstanding(), "report count");
    if (scoreboard.outstanding() != 0) begin
      for (int c = 0; c < 32; c++) begin
        foreach (scoreboard.pending[c][k]) begin
          tb_log::error($sformatf("no report for %s", scoreboard.pending[c][k].burst.describe()),
                        $sformatf("lost burst %0d", scoreboard.pending[c][k].burst.id));
        end
      end
    end
    require(scoreboard.compared > 0, "no report was compared");
    require(scoreboard.measurement_checked > 0 || scoreboard.compared == 0, "no measurement was checked");
    require(!scoreboard.check_latency || scoreboard.latency_checked > 0 || scoreboard.compared == 0,
            "no latency was checked");
    require(codewords_dumped > 0, "no codeword dumped for the RS cross-check");
    $display("SUMMARY %s: %0d reports compared, %0d payloads, %0d measurements, %0d latencies (worst %0d cycles), %0d errors",
             test_name, scoreboard.compared, scoreboard.payload_checked, scoreboard.measurement_checked,
             scoreboard.latency_checked, scoreboard.worst_latency, tb_log::errors);
    foreach (scoreboard.toa_error_count[q]) begin
      $display("TOA %0.2f dB: %0d bursts, mean %0.3f, RMS %0.3f, MCRB %0.3f (1/64 symbol)", q / 4.0,
               scoreboard.toa_error_count[q], scoreboard.toa_error_sum[q] / scoreboard.toa_error_count[q],
               scoreboard.toa_rms(q), 64.0 * $sqrt(tb_model::toa_mcrb(q / 4.0)));
    end
    if (tb_log::errors != 0) failures.push_back($sformatf("%0d errors", tb_log::errors));
    if (failures.size() == 0) begin
      $display("PASS %s", test_name);
    end else begin
      reason = failures[0];
      for (int k = 1; k < failures.size(); k++) reason = {reason, ", ", failures[k]};
      $display("FAIL %s: %s", test_name, reason);
    end
  endfunction

endclass
