// Packet error rate and offset sweep tests, with every burst dumped for the NumPy receiver

typedef enum int {
  OutcomeOk,
  OutcomeRsFail,
  OutcomeHdrFail,
  OutcomeTruncated,
  OutcomeNoReport,
  OutcomeBadPayload
} outcome_e;

// Takes whatever the block reports and keeps the outcome of each burst. A report belongs to the
// oldest burst of its channel whose true TOA lies within four symbols of the reported one.
class tb_outcome_scoreboard extends tb_scoreboard;

  localparam real ToaWindow = 256.0;

  tb_burst waiting[32][$];
  int result_file;
  int bursts;
  int failures;
  int spurious;
  int strict_level = -1;
  outcome_e wanted_outcome = OutcomeOk;
  int failures_by_level[int];
  int bursts_by_level[int];

  function new();
    result_file = $fopen("per_results.txt", "w");
  endfunction

  function void expect_burst(tb_burst b);
    waiting[b.channel].push_back(b);
  endfunction

  function int level(tb_burst b);
    return b.noise_free ? -1 : int'(b.esn0_qdb);
  endfunction

  function void record(tb_burst b, outcome_e outcome, real toa_error, bit header);
    int key = level(b);
    bursts++;
    bursts_by_level[key]++;
    if (outcome != OutcomeOk) begin
      failures++;
      failures_by_level[key]++;
    end
    $fdisplay(result_file, "%0d %0d %0.3f %0d", b.id, outcome, toa_error, header);

    // Clean and 10 dB bursts must always decode, or fail their header where the test broke it
    if (outcome != wanted_outcome && (b.noise_free || int'(b.esn0_qdb) >= strict_level) && strict_level >= 0) begin
      tb_log::error($sformatf("burst %0d ended as %s: %s", b.id, outcome.name(), b.describe()),
                    $sformatf("outcome burst %0d", b.id));
    end
  endfunction

  function outcome_e judge(tb_burst b, tb_report r);
    int index = 0;
    if (r.status() != int'(StatusOk)) return outcome_e'(r.status());
    if (r.bytes.size() != b.depth * b.kprime) return OutcomeBadPayload;
    foreach (b.data[c]) begin
      foreach (b.data[c][j]) begin
        if (r.bytes[index] != b.data[c][j]) return OutcomeBadPayload;
        index++;
      end
    end
    return OutcomeOk;
  endfunction

  // A header counts as kept when the report names the sent code, even if the burst failed later
  function bit header_kept(tb_burst b, tb_report r);
    if (r.status() == int'(StatusHdrFail)) return 0;
    return r.rate() == b.rate && r.rs_code() == b.rs_code && r.kprime() == b.kprime && r.depth() == b.depth;
  endfunction

  virtual function void check(tb_report r);
    int channel = r.channel();
    real error;
    tb_burst b;
    history.push_back(r);
    compared++;
    expected_total++;
    measurement_checked++;
    rotations_seen[r.rotation()]++;
    while (waiting[channel].size() != 0) begin
      b = waiting[channel][0];
      error = real'(r.toa()) - b.toa_true;
      if (error < -ToaWindow) break;
      void'(waiting[channel].pop_front());
      if (error > ToaWindow) begin
        record(b, OutcomeNoReport, 0.0, 0);
        continue;
      end
      record(b, judge(b, r), error, header_kept(b, r));
      return;
    end
    spurious++;
    tb_log::note($sformatf("report matches no burst: %s", r.describe()));
  endfunction

  // Bursts still waiting once the input has drained never found their UW
  function void close();
    for (int c = 0; c < 32; c++) begin
      while (waiting[c].size() != 0) record(waiting[c].pop_front(), OutcomeNoReport, 0.0, 0);
    end
    $fclose(result_file);
  endfunction

endclass

class tb_per_tests;

  tb_env env;
  tb_outcome_scoreboard outcomes;
  int dump_file;
  int unsigned thresholds[32];
  int amplitude_low_of[32];

  function new(tb_env env);
    this.env = env;
    outcomes = new();
    env.scoreboard = outcomes;
    env.monitor.scoreboard = outcomes;
    env.scoreboard.check_latency = 0;
    dump_file = $fopen("per_bursts.txt", "w");
  endfunction

  task run(string name);
    case (name)
      "per": per();
      "per_short": per_short();
      "sweep": sweep();
      default: env.fail_now({"unknown test ", name});
    endcase
  endtask

  function tb_burst draw(int channel, int inner, int level_qdb, int kprime, int amplitude_low);
    tb_burst b = env.new_burst(channel);
    if (!b.randomize() with {
          rate == inner;
          rs_code == 0;
          depth == 1;
          noise_free == (level_qdb < 0);
          amplitude inside {[amplitude_low : amplitude_low + amplitude_low / 8]};
        }) begin
      env.fail_now("burst randomize failed");
    end

    // Set after randomize because Es/N0 may lie below the range of the burst class
    if (level_qdb >= 0) b.esn0_qdb = level_qdb;
    b.kprime = kprime;
    b.fill_payload();
    return b;
  endfunction

  function void dump(tb_burst b, const ref bit [31:0] words[$]);
    string line;
    $fdisplay(dump_file, "burst %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.4f", b.id,
              b.channel, b.rate, b.rs_code, b.kprime, b.depth, b.noise_free, b.esn0_qdb, b.amplitude,
              thresholds[b.channel], env.acq_bins[b.channel], b.uw_select, b.freq_micro, b.timing_step,
              b.lead_symbols, b.first_index, b.toa_true);
    line = "";
    foreach (b.data[c]) foreach (b.data[c][j]) line = {line, $sformatf("%02h", b.data[c][j])};
    $fdisplay(dump_file, "%s", line);
    line = "";
    foreach (words[n]) line = {line, $sformatf("%08h", words[n])};
    $fdisplay(dump_file, "%s", line);
  endfunction

  function void send(tb_burst b);
    bit [31:0] words[$];
    b.transmit();
    env.dump_codewords(b);
    tb_channel::render(b, env.driver.queued[b.channel], words);
    env.driver.watch[b.channel].push_back(b);
    env.driver.push(b.channel, words);
    outcomes.expect_burst(b);
    dump(b, words);
  endfunction

  task configure_all(int active);
    for (int c = 0; c < active; c++) begin
      thresholds[c] = env.threshold(c);
      env.configure(c);
    end
  endtask

  function void send_all(int active);
    real sigma;
    tb_burst b;
    for (int c = 0; c < active; c++) begin
      sigma = 0.0;
      while (env.plan[c].size() != 0) begin
        b = env.plan[c].pop_front();
        send(b);
        sigma = b.noise_free ? 0.0 : b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
      end
      env.send_gap(c, 48, sigma);
    end
  endfunction

  // Reports may come up to the latency limit after the last sample, so we wait well past it
  task drain();
    while (!env.driver.idle()) #1000;
    #(10 * 60000);
    outcomes.close();
    $fclose(dump_file);
  endtask

  // Bursts of one inner rate at one Es/N0, spread over every channel
  function void plan_point(int inner, int level_qdb, int count, int kprime);
    for (int k = 0; k < count; k++) begin
      env.plan_burst(draw(k % env.channels, inner, level_qdb, kprime, per_amplitude(k % env.channels)), k % env.channels);
    end
  endfunction

  task run_plan();
    configure_all(env.channels);
    env.driver.min_gap = 9 * env.channels;
    env.driver.max_gap = 11 * env.channels;
    send_all(env.channels);
    drain();
  endtask

  task per();
    int inner = 0;
    int level_qdb = 24;
    int count = 32;
    int kprime = 64;
    void'($value$plusargs("rate=%d", inner));
    void'($value$plusargs("esn0=%d", level_qdb));
    void'($value$plusargs("bursts=%d", count));
    void'($value$plusargs("kprime=%d", kprime));
    for (int c = 0; c < env.channels; c++) env.set_channel(c, $urandom_range(512000, 64000), $urandom_range(3, 0), 16);
    plan_point(inner, level_qdb, count, kprime);
    run_plan();
    $display("PER rate %0d Es/N0 %0.2f dB: %0d of %0d bursts failed, %0d reports matched no burst", inner,
             level_qdb / 4.0, outcomes.failures, outcomes.bursts, outcomes.spurious);
    print_uw_misses();
    env.require(outcomes.bursts == count, "burst count");
  endtask

  // UW misses of every kind, for information only
  task print_uw_misses();
    bit [31:0] value;
    int total = 0;
    string line = "";
    for (int c = 0; c < env.channels; c++) begin
      env.regs.read_channel(c, tb_register_bfm::ChUwMiss, value);
      total += int'(value);
      line = {line, $sformatf(" %0d", value)};
    end
    $display("UW misses: %0d, by channel%s", total, line);
  endtask

  // Rate 1/2 at 3 dB and rate 7/8 at 7 dB, both near their 1 % PER point
  task per_short();
    for (int c = 0; c < env.channels; c++) env.set_channel(c, $urandom_range(512000, 64000), $urandom_range(3, 0), 16);
    plan_point(0, 12, 16, 64);
    plan_point(4, 28, 16, 64);
    run_plan();
    $display("PER short: %0d of %0d bursts failed, %0d reports matched no burst", outcomes.failures, outcomes.bursts,
             outcomes.spurious);
    env.require(outcomes.bursts == 32, "burst count");
  endtask

  // One amplitude range per channel keeps its detection threshold meaningful
  function int per_amplitude(int channel);
    if (amplitude_low_of[channel] == 0) amplitude_low_of[channel] = $urandom_range(850, 160);
    return amplitude_low_of[channel];
  endfunction

  // Frequency over the whole acquisition range and timing over a whole symbol, clean, 10 and 6 dB
  task sweep();
    int levels[3] = '{-1, 40, 24};
    int rates[4] = '{64000, 512000, 128000, 256000};
    int points = 12;
    int active = 4;
    int channel;
    tb_burst b;
    outcomes.strict_level = 40;
    for (int c = 0; c < active; c++) env.set_channel(c, rates[c], $urandom_range(3, 0), 16);
    foreach (levels[l]) begin
      for (int k = 0; k < points; k++) begin
        channel = (l * points + k) % active;
        b = draw(channel, $urandom_range(4, 0), levels[l], $urandom_range(48, 8), per_amplitude(channel));
        case (k % 6)
          0: b.freq_micro = b.freq_limit_micro;
          1: b.freq_micro = -b.freq_limit_micro;
          2: b.freq_micro = 0;
          default: ;
        endcase
        b.timing_step = (k * 4096 + $urandom_range(4096 / points - 1, 0)) / points;
        env.plan_burst(b, channel);
      end
    end
    configure_all(active);
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    send_all(active);
    drain();
    foreach (levels[l]) begin
      $display("SWEEP %s: %0d of %0d bursts failed", levels[l] < 0 ? "noise-free" : $sformatf("%0.2f dB", levels[l] / 4.0),
               outcomes.failures_by_level[levels[l]], outcomes.bursts_by_level[levels[l]]);
    end
    env.require(outcomes.bursts == 3 * points, "burst count");
  endtask

endclass
