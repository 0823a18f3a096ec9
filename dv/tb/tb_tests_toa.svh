// TOA spread with the carrier ahead of the receive filter

// The bursts of toa_rms on one channel with ACQ_RANGE at its largest. The offsets are spread
// evenly over the whole range in bands of the magnitude, so the log can break the spread down by
// offset. Every burst is dumped for the floating-point receiver as in the PER tests.
class tb_toa_offset;

  localparam int Bins = 32;
  localparam int Bands = 8;

  tb_env env;
  int channel;
  int count = 64;
  int levels[2] = '{24, 40};
  int dump_file;
  int result_file;
  tb_expect expects[$];

  function new(tb_env env);
    this.env = env;
  endfunction

  static task start(tb_env env);
    tb_toa_offset test = new(env);
    test.toa_offset();
  endtask

  // Band of the offset's magnitude
  function int band_of(tb_burst b);
    int magnitude = b.freq_micro < 0 ? -b.freq_micro : b.freq_micro;
    int band = magnitude * Bands / b.freq_limit_micro;
    return band < Bands ? band : Bands - 1;
  endfunction

  function void plan(int level_low);
    tb_burst b;
    int width;
    foreach (levels[s]) begin
      for (int k = 0; k < count; k++) begin
        b = env.new_burst(channel);
        if (!b.randomize() with {
              rate == 0;
              rs_code == 1;
              depth == 1;
              kprime <= 8;
              noise_free == 0;
              esn0_qdb == levels[s];
              amplitude inside {[level_low : level_low + level_low / 8]};
            }) begin
          env.fail_now("burst randomize failed");
        end
        width = b.freq_limit_micro / Bands;
        b.freq_micro = $urandom_range(width * (k % Bands + 1), width * (k % Bands));
        if ($urandom_range(1, 0)) b.freq_micro = -b.freq_micro;
        b.carrier_before_filter = 1;
        env.plan_burst(b, channel);
      end
    end
  endfunction

  function void dump(tb_burst b, int unsigned threshold, const ref bit [31:0] words[$]);
    string line;
    $fdisplay(dump_file, "burst %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.4f", b.id,
              b.channel, b.rate, b.rs_code, b.kprime, b.depth, b.noise_free, b.esn0_qdb, b.amplitude, threshold,
              env.acq_bins[b.channel], b.uw_select, b.freq_micro, b.timing_step, b.lead_symbols, b.first_index,
              b.toa_true);
    line = "";
    foreach (b.data[c]) foreach (b.data[c][j]) line = {line, $sformatf("%02h", b.data[c][j])};
    $fdisplay(dump_file, "%s", line);
    line = "";
    foreach (words[n]) line = {line, $sformatf("%08h", words[n])};
    $fdisplay(dump_file, "%s", line);
  endfunction

  // Es/N0 with this channel is the subject of esn0_offset, so it is not checked here
  function void send(tb_burst b, int unsigned threshold);
    bit [31:0] words[$];
    tb_expect e;
    b.transmit();
    env.dump_codewords(b);
    tb_channel::render(b, env.driver.queued[b.channel], words);
    env.driver.watch[b.channel].push_back(b);
    env.driver.push(b.channel, words);
    e = tb_model::predict(b);
    e.check_esn0 = 0;
    env.scoreboard.expect_report(e);
    expects.push_back(e);
    dump(b, threshold, words);
  endfunction

  // Outcome codes and header flag of per_results.txt, for per.py
  function void record(tb_expect e);
    tb_burst b = e.burst;
    tb_report r = e.received;
    int outcome;
    bit header;
    if (r == null) begin
      $fdisplay(result_file, "%0d 4 0.000 0", b.id);
      return;
    end
    outcome = r.status();
    if (outcome == 0 && r.bytes.size() != e.bytes.size()) outcome = 5;
    foreach (e.bytes[j]) if (outcome == 0 && r.bytes[j] != e.bytes[j]) outcome = 5;
    header = r.status() != int'(StatusHdrFail) && r.rate() == b.rate && r.rs_code() == b.rs_code &&
        r.kprime() == b.kprime && r.depth() == b.depth;
    $fdisplay(result_file, "%0d %0d %0.3f %0d", b.id, outcome, real'(r.toa()) - b.toa_true, header);
  endfunction

  // One line per burst and the spread by band, for information
  function void summarize();
    real squares[2][Bands];
    real sums[2][Bands];
    int counts[2][Bands];
    real error;
    real width = Bins / 128.0 / Bands;
    tb_burst b;
    foreach (expects[k]) begin
      b = expects[k].burst;
      if (expects[k].received == null) continue;
      error = real'(expects[k].received.toa()) - b.toa_true;
      $display("TOA OFFSET burst %0d f %0d ppm timing %0d/1024 %0.2f dB: error %0.3f/64 symbol", b.id, b.freq_micro,
               b.timing_step, b.esn0_db(), error);
      foreach (levels[s]) begin
        if (b.esn0_qdb != levels[s]) continue;
        squares[s][band_of(b)] += error ** 2;
        sums[s][band_of(b)] += error;
        counts[s][band_of(b)]++;
      end
    end
    foreach (levels[s]) begin
      for (int band = 0; band < Bands; band++) begin
        if (counts[s][band] == 0) continue;
        $display("TOA OFFSET %0.2f dB, |f| %0.3f to %0.3f of the symbol rate: %0d bursts, mean %0.3f, RMS %0.3f (1/64 symbol)",
                 levels[s] / 4.0, band * width, (band + 1) * width, counts[s][band], sums[s][band] / counts[s][band],
                 $sqrt(squares[s][band] / counts[s][band]));
      end
    end
  endfunction

  task toa_offset();
    int level_low;
    int unsigned threshold;
    real sigma = 0.0;
    real rms;
    real bound;
    tb_burst b;
    void'($value$plusargs("bursts=%d", count));
    channel = $urandom_range(env.channels - 1, 0);
    env.set_channel(channel, $urandom_range(512000, 64000), $urandom_range(3, 0), Bins);

    // Amplitude plus four sigma of the noise at 6 dB stays below full scale
    level_low = $urandom_range(600, 160);
    plan(level_low);
    threshold = env.threshold(channel);
    env.configure(channel);
    dump_file = $fopen("per_bursts.txt", "w");
    result_file = $fopen("per_results.txt", "w");
    while (env.plan[channel].size() != 0) begin
      b = env.plan[channel].pop_front();
      send(b, threshold);
      sigma = b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
    end
    env.send_gap(channel, 48, sigma);
    env.wait_done();
    foreach (expects[k]) record(expects[k]);
    $fclose(dump_file);
    $fclose(result_file);
    summarize();

    foreach (levels[s]) begin
      rms = env.scoreboard.toa_rms(levels[s]);
      bound = 1.5 * 64.0 * $sqrt(tb_model::toa_mcrb(levels[s] / 4.0));
      env.require(rms >= 0.0, $sformatf("no TOA measured at %0.2f dB", levels[s] / 4.0));
      $display("TOA OFFSET %0.2f dB: RMS %0.3f against 1.5 MCRB %0.3f (1/64 symbol)", levels[s] / 4.0, rms, bound);
      if (rms > bound) begin
        tb_log::error($sformatf("TOA RMS %0.3f at %0.2f dB above 1.5 MCRB %0.3f with the carrier ahead of the filter",
                                rms, levels[s] / 4.0, bound), $sformatf("toa rms %0.2f dB", levels[s] / 4.0));
      end
    end
  endtask

endclass
