// Good bursts behind failed ones, reached by the chain of detections

typedef enum int {
  RunAtStart,
  RunInMiddle,
  RunAtEnd
} run_place_e;

// Holds every report to the reference model. Reports are matched to their bursts by TOA, so a
// lost burst is named where it was lost and does not shift the later comparisons. Every dumped
// burst also goes to the outcome record that the floating-point receiver is compared with.
class tb_chain_scoreboard extends tb_scoreboard;

  localparam real ToaWindow = 256.0;

  tb_outcome_scoreboard outcomes;
  bit lost[int];

  function new();
    super.new();
    outcomes = new();
  endfunction

  function void give_up(tb_expect e);
    expected_total--;
    lost[e.burst.id] = 1;
    tb_log::error($sformatf("no report for %s", e.burst.describe()), $sformatf("lost burst %0d", e.burst.id));
  endfunction

  virtual function void check(tb_report r);
    int channel = r.channel();
    outcomes.check(r);
    while (pending[channel].size() != 0 && real'(r.toa()) - pending[channel][0].burst.toa_true > ToaWindow) begin
      give_up(pending[channel].pop_front());
    end
    if (pending[channel].size() == 0 || pending[channel][0].burst.toa_true - real'(r.toa()) > ToaWindow) begin
      history.push_back(r);
      tb_log::error($sformatf("report matches no burst: %s", r.describe()), $sformatf("unexpected ch %0d", channel));
      return;
    end
    super.check(r);
  endfunction

  // Bursts still waiting once the input has drained got no report
  function void close();
    for (int c = 0; c < 32; c++) begin
      while (pending[c].size() != 0) give_up(pending[c].pop_front());
    end
    outcomes.close();
  endfunction

endclass

class tb_chain_tests;

  localparam int Slots = 8;
  localparam int GuardSymbols = 8;
  localparam int LinkSamples = 544;
  localparam int TailSymbols = 48;

  // A link that passes tracks symbol k from D + 544 + 4k, and after a UW miss on symbol k the
  // next link is taken where symbol k + 1 would have been fetched. Before symbol 312 a search
  // ends early only on the last symbol of a block, from block 3 on, and from 312 on it can end on
  // any symbol. Stamps trail the detection points by a few samples of polling.
  localparam int BlockSymbols = 16;
  localparam int FirstEarlyBlock = 3;
  localparam int LimitSymbol = 312;
  localparam int HoldSymbols = 112;
  localparam int LastSymbol = 32767;
  localparam int StampSlack = 16;

  // Windows that open on a run in the failed payload. The constant symbols of a run start 6
  // symbols into its first byte at rate 1/2, and we keep 2 symbols clear of each end for the
  // pulse tails. A window stays open 16 symbols past the good burst, and the noise after it also
  // covers a link on the good burst that tracks to the limit and the failed link after that.
  localparam int RunWindowBytes = 24;
  localparam int RunEdgeSymbols = 2;
  localparam int EncoderSymbols = 6;
  localparam int WindowTailSymbols = 16;
  localparam int RunWindowGapSymbols = 2 * LinkSamples / 4 + LimitSymbol + TailSymbols;

  tb_env env;
  tb_tests_load load;
  tb_chain_scoreboard board;
  int carrier_reach = PreambleSymbols + BlockSymbols;
  string name;
  int active;
  int rounds;
  int dump_file;
  int unsigned thresholds[Slots];

  tb_burst failed[Slots][$];
  tb_burst good[Slots][$];
  bit failed_reported[int];
  string label_of[int];
  real run_end_symbol[int];
  int run_bytes[int];

  // Windows by good burst, planned in symbols and armed at samples: the scheduled window, which
  // opens lead symbols before the preamble or window_start samples after the failed preamble's
  // start, and a slot window over the failed burst on some
  int window_lead[int];
  longint window_start[int];
  int window_length[int];
  int slot_length[int];
  longint window_open[int];
  longint window_close[int];
  longint slot_open[int];

  // Everything sent on a channel, for the dump of each good burst with what came before it
  bit [31:0] stream[Slots][$];
  longint stream_base[Slots];
  int pushed[Slots];
  int launched[Slots];
  longint search_start[int];

  longint detections[Slots][$];
  bit watching;
  bit stopped;
  int failed_pairs;

  function new(tb_env env, string name);
    this.env = env;
    this.name = name;
    load = new(env);
    board = new();
    env.scoreboard = board;
    env.monitor.scoreboard = board;
    dump_file = $fopen("per_bursts.txt", "w");
    active = env.channels < Slots ? env.channels : Slots;
    rounds = 4;
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  static task start(tb_env env, string name);
    tb_chain_tests test = new(env, name);
    test.run();
  endtask

  // Bursts

  function tb_burst failed_burst(int s, int code_rate, int data_bytes, int amplitude, int level_qdb);
    tb_burst b = env.new_burst(s);
    if (!b.randomize() with {
          rate == code_rate;
          rs_code == 1;
          depth == 1;
          kprime == data_bytes;
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.noise_free = level_qdb < 0;
    if (level_qdb >= 0) b.esn0_qdb = level_qdb;
    b.amplitude = amplitude;
    b.header_fault = header_fault_e'($urandom_range(4, 1));
    b.guard_symbols = GuardSymbols;
    return b;
  endfunction

  function tb_burst good_burst(int s, int amplitude, int level_qdb);
    tb_burst b = env.new_burst(s);
    if (!b.randomize() with {
          kprime <= 16;
          depth == 1;
        }) begin
      env.fail_now("burst randomize failed");
    end
    b.channel = 5'(s);
    b.sym_rate = env.sym_rate[s];
    b.uw_select = 2'(env.uw_select[s]);
    b.noise_free = level_qdb < 0;
    if (level_qdb >= 0) b.esn0_qdb = level_qdb;
    b.amplitude = amplitude;
    b.lead_symbols = 0;
    return b;
  endfunction

  // Sends length bytes of value from data byte first on, and notes the payload symbol where the
  // constant symbols end. With I = 1 the bytes go out in order, 4 / R symbols each at rate R.
  function void put_run(tb_burst b, int first, int length, int value);
    real code_rates[5] = '{0.5, 2.0 / 3.0, 0.75, 5.0 / 6.0, 0.875};
    for (int j = first; j < first + length; j++) b.data[0][j] = value;
    run_bytes[b.id] = length;
    run_end_symbol[b.id] = 4.0 / code_rates[b.rate] * (first + length);
  endfunction

  function longint run_end(tb_burst b);
    return b.preamble_start() + 4 * (tb_tests_load::HeaderEndSymbols + longint'(run_end_symbol[b.id]));
  endfunction

  function void pair(int s, tb_burst f, tb_burst g, string label, bit reported = 1);
    failed[s].push_back(f);
    good[s].push_back(g);
    failed_reported[f.id] = reported;
    label_of[g.id] = label;
  endfunction

  // Stream

  function void append(int s, const ref bit [31:0] words[$]);
    foreach (words[n]) stream[s].push_back(words[n]);
  endfunction

  function void render(int s, tb_burst b);
    bit [31:0] segment[$];
    b.transmit();
    env.dump_codewords(b);
    tb_channel::render(b, stream_base[s] + stream[s].size(), segment);
    append(s, segment);
    env.driver.watch[s].push_back(b);
  endfunction

  function void gap(int s, int samples, real sigma);
    bit [31:0] segment[$];
    tb_channel::render_gap(samples, sigma, {$urandom, $urandom}, segment);
    append(s, segment);
  endfunction

  function void push_rest(int s);
    bit [31:0] segment[$];
    while (pushed[s] < stream[s].size()) begin
      segment.push_back(stream[s][pushed[s]]);
      pushed[s]++;
    end
    env.driver.push(s, segment);
  endfunction

  // A failed burst, the good one at minimum guard and the good one's own guard. Search for the
  // pair starts after the last sample of the good burst before it.
  function void render_pair(int s, int k);
    tb_burst f = failed[s][k];
    tb_burst g = good[s][k];
    tb_expect e;
    search_start[g.id] = k == 0 ? stream_base[s] : good[s][k-1].last_sample_index + 1;
    render(s, f);
    e = tb_model::predict(f);
    f.in_window = failed_reported[f.id];
    if (failed_reported[f.id]) env.scoreboard.expect_report(e);
    render(s, g);
    e = tb_model::predict(g);
    env.scoreboard.expect_report(e);
    board.outcomes.expect_burst(g);
  endfunction

  // The good burst goes out with every sample from the point where its search began, so the
  // floating-point receiver meets the failed burst first. A window over the failed burst and the
  // scheduled one after it are dumped as one, which holds while the chain of links runs on
  // through the gap between them.
  function void dump(int s, tb_burst g);
    string line;
    longint first = search_start[g.id];
    longint opening = first;
    longint close = -1;
    if (window_open.exists(g.id)) begin
      opening = slot_open.exists(g.id) ? slot_open[g.id] : window_open[g.id];
      close = window_close[g.id];
    end
    $fdisplay(dump_file, "burst %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0.4f %0d %0d %0d %0d",
              g.id, g.channel, g.rate, g.rs_code, g.kprime, g.depth, g.noise_free, g.esn0_qdb, g.amplitude,
              thresholds[s], env.acq_bins[s], g.uw_select, g.freq_micro, g.timing_step, g.lead_symbols, first,
              g.toa_true, opening, close, first, env.max_depth);
    line = "";
    foreach (g.data[c]) foreach (g.data[c][j]) line = {line, $sformatf("%02h", g.data[c][j])};
    $fdisplay(dump_file, "%s", line);
    line = "";
    for (longint n = first; n < g.first_index + g.segment_samples; n++) begin
      line = {line, $sformatf("%08h", stream[s][n-stream_base[s]])};
    end
    $fdisplay(dump_file, "%s", line);
  endfunction

  function void setup_thresholds();
    tb_burst list[$];
    for (int s = 0; s < active; s++) begin
      list.delete();
      foreach (failed[s][k]) list.push_back(failed[s][k]);
      foreach (good[s][k]) list.push_back(good[s][k]);
      thresholds[s] = load.threshold_for(s, list);
    end
  endfunction

  // Detections and window arming

  // Arms the windows of a channel's next pair once both window sets are empty and every earlier
  // sample has been taken, then sends the pair, so that each window opens at a known sample
  task launch(int s);
    bit [31:0] value;
    tb_burst g;
    if (launched[s] >= good[s].size() || env.driver.accepted[s] != env.driver.queued[s]) return;
    env.regs.read_channel(s, tb_register_bfm::ChStatus, value);
    if (value[4:3] != 0) return;
    g = good[s][launched[s]];
    render_pair(s, launched[s]);
    if (slot_length.exists(g.id)) begin
      slot_open[g.id] = failed[s][launched[s]].preamble_start() - 4 * GuardSymbols;
      env.regs.sw_window(s, slot_open[g.id], slot_length[g.id]);
    end
    if (window_start.exists(g.id)) begin
      window_open[g.id] = failed[s][launched[s]].preamble_start() + window_start[g.id];
      window_length[g.id] = int'((g.last_sample_index - window_open[g.id]) / 4) + WindowTailSymbols;
    end else begin
      window_open[g.id] = g.preamble_start() - 4 * window_lead[g.id];
    end
    window_close[g.id] = window_open[g.id] + 4 * window_length[g.id];
    env.regs.sw_window(s, window_open[g.id], window_length[g.id]);

    // A window that closes after the good burst gets noise up to its close, so that the channel
    // searches past it before the next pair. After an earlier close the gap is shorter or empty.
    gap(s, int'(window_close[g.id] - g.last_sample_index) +
        4 * (window_start.exists(g.id) ? RunWindowGapSymbols : TailSymbols), load.sigma_of(g));
    dump(s, g);
    push_rest(s);
    launched[s]++;
  endtask

  task serve();
    bit [31:0] count[Slots];
    bit [31:0] value;
    watching = 1;
    stopped = 0;
    fork
      begin
        while (watching) begin
          for (int s = 0; s < active; s++) begin
            launch(s);
            env.regs.read_channel(s, tb_register_bfm::ChDetect, value);
            if (value != count[s]) detections[s].push_back(env.driver.accepted[s]);
            count[s] = value;
          end
        end
        stopped = 1;
      end
    join_none
  endtask

  // A lost good burst leaves its report outstanding, so we stop waiting well past the latency
  // limit and let the checks name it
  task drain();
    longint deadline;
    bit busy = 1;
    while (busy) begin
      #(10 * 1000);
      busy = !env.driver.idle();
      for (int s = 0; s < active; s++) if (launched[s] < good[s].size()) busy = 1;
    end
    deadline = tb_log::cycle() + 60000;
    while (env.scoreboard.outstanding() != 0 && tb_log::cycle() < deadline) #(10 * 1000);
    #(10 * 3000);
    watching = 0;
    wait (stopped);
    board.close();
    $fclose(dump_file);
  endtask

  // Checks

  function string outcome_of(tb_burst b);
    tb_report r;
    foreach (board.history[n]) begin
      r = board.history[n];
      if (r.channel() != b.channel) continue;
      if (real'(r.toa()) - b.toa_true > tb_chain_scoreboard::ToaWindow) continue;
      if (real'(r.toa()) - b.toa_true < -tb_chain_scoreboard::ToaWindow) continue;
      return $sformatf("%s esn0 %0.2f", r.status() == 0 ? "ok" : r.status() == 1 ? "rs_fail" :
                       r.status() == 2 ? "hdr_fail" : "truncated", r.esn0_qdb() / 4.0);
    end
    return "no report";
  endfunction

  // Tracked symbol on which a UW search ended, from the samples between the stamps of its link
  // and the next one, or -1 where no UW miss can end it
  function int search_end(longint distance);
    longint early;
    if (distance >= LinkSamples + 4 * LimitSymbol + 4 - StampSlack) begin
      if (distance > LinkSamples + 4 * (LastSymbol + 1) + StampSlack) return -1;
      return distance <= LinkSamples + 4 * (LimitSymbol + 1) ? LimitSymbol : int'((distance - LinkSamples) / 4) - 1;
    end
    for (int b = FirstEarlyBlock; BlockSymbols * b + BlockSymbols - 1 < LimitSymbol; b++) begin
      early = LinkSamples + 4 * BlockSymbols * (b + 1);
      if (distance >= early - StampSlack && distance <= early + StampSlack) return BlockSymbols * b + BlockSymbols - 1;
    end
    return -1;
  endfunction

  // Detections from the failed burst's own to the good burst's end. After a link that passed on
  // a run, the next link must come where a UW miss puts it, and a search held past symbol 312
  // must end within 113 symbols of the last carrier block, which ends at most carrier_reach
  // symbols past the good preamble's start. ends lists the tracked symbol on which each such
  // search ended.
  function string check_links(int s, int k, output string ends);
    tb_burst f = failed[s][k];
    tb_burst g = good[s][k];
    longint header_end = f.preamble_start() + 4 * tb_tests_load::HeaderEndSymbols;
    longint hold_end = g.preamble_start() + 4 * (carrier_reach + HoldSymbols + 2) + StampSlack;
    longint points[$];
    int symbol;
    string verdict = "";
    ends = "";
    foreach (detections[s][n]) begin
      if (detections[s][n] >= f.first_index && detections[s][n] <= g.last_sample_index) points.push_back(detections[s][n]);
    end
    if (!run_end_symbol.exists(f.id)) return "";
    for (int n = 0; n + 1 < points.size(); n++) begin
      if (points[n] < header_end - 4 * 8 || points[n] >= g.preamble_start()) continue;
      if (points[n+1] - points[n] <= LinkSamples + 64) continue;
      symbol = search_end(points[n+1] - points[n]);
      if (symbol < 0) begin
        verdict = {verdict, $sformatf(", link after %0d searched to %0d, which no UW miss explains", points[n], points[n+1])};
      end else if (symbol > LimitSymbol && points[n+1] > hold_end) begin
        verdict = {verdict, $sformatf(", link after %0d held its search to %0d, past the good preamble's hold", points[n], points[n+1])};
      end else begin
        ends = {ends, $sformatf(" %0d", symbol)};
      end
    end
    return verdict;
  endfunction

  function void check_pair(int s, int k);
    tb_burst f = failed[s][k];
    tb_burst g = good[s][k];
    string points = "";
    string verdict = "";
    string links;
    string ends;
    foreach (detections[s][n]) begin
      if (detections[s][n] >= f.first_index && detections[s][n] <= g.last_sample_index) begin
        points = {points, $sformatf(" %0d", detections[s][n])};
      end
    end
    if (board.lost.exists(g.id)) verdict = ", good burst lost";
    if (failed_reported[f.id] && board.lost.exists(f.id)) verdict = {verdict, ", failed burst not reported"};
    links = check_links(s, k, ends);
    verdict = {verdict, links};
    if (ends != "") points = {points, ", UW searches ended on symbols", ends};
    $display("CHAIN %s ch %0d pair %0d, %s: failed %0d (rate %0d k' %0d, %s, amp %0d, f %0d ppm, samples %0d to %0d%s) %s, good %0d (rate %0d, amp %0d, f %0d ppm, preamble at %0d) %s, detections after%s%s",
             name, s, k, label_of[g.id], f.id, f.rate, f.kprime, f.noise_free ? "noise-free" : $sformatf("%0.2f dB", f.esn0_db()),
             f.amplitude, f.freq_micro, f.first_index, f.last_sample_index,
             run_end_symbol.exists(f.id) ? $sformatf(", constant run to %0d", run_end(f)) : "",
             failed_reported[f.id] ? outcome_of(f) : "no report expected", g.id, g.rate, g.amplitude, g.freq_micro,
             g.preamble_start(), outcome_of(g), points, verdict == "" ? "" : {" FAILED", verdict});

    // Lost and unreported bursts are errors of the scoreboard already
    if (verdict != "") failed_pairs++;
    if (links != "") tb_log::error($sformatf("ch %0d pair %0d%s", s, k, links), $sformatf("chain ch %0d pair %0d", s, k));
  endfunction

  task check_channel(int s);
    bit [31:0] value;
    bit [31:0] misses;
    bit [31:0] peak_fails;
    int hdr_fails = 0;
    int oks = 0;
    foreach (failed[s][k]) begin
      if (failed_reported[failed[s][k].id]) begin
        if (failed[s][k].header_valid()) oks++;
        else hdr_fails++;
      end
    end
    foreach (good[s][k]) if (!board.lost.exists(good[s][k].id)) oks++;
    env.regs.read_channel(s, tb_register_bfm::ChOk, value);
    if (value != oks) tb_log::error($sformatf("ch %0d: CH_OK %0d, expected %0d", s, value, oks));
    env.regs.read_channel(s, tb_register_bfm::ChHdrFail, value);
    if (value != hdr_fails) tb_log::error($sformatf("ch %0d: CH_HDR_FAIL %0d, expected %0d", s, value, hdr_fails));
    env.regs.read_channel(s, tb_register_bfm::ChTruncated, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_TRUNCATED %0d", s, value));
    env.regs.read_channel(s, tb_register_bfm::ChDropped, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_DROPPED %0d", s, value));
    env.regs.read_channel(s, tb_register_bfm::ChWinDiscard, value);
    if (value != 0) tb_log::error($sformatf("ch %0d: CH_WIN_DISCARD %0d", s, value));
    env.regs.read_channel(s, tb_register_bfm::ChUwMiss, misses);
    env.regs.read_channel(s, tb_register_bfm::ChPeakFail, peak_fails);
    $display("CHAIN %s ch %0d: threshold %0d, CH_UW_MISS %0d, CH_PEAK_FAIL %0d", name, s, thresholds[s], misses, peak_fails);
  endtask

  // Plans

  // Runs of 8 and 16 bytes of 0x00 and 0xFF at the start, middle and end of the data of a
  // hdr_fail burst at rate 1/2 with t = 8, the shortest parity. Runs at the end and in the middle
  // move by up to 20 bytes, which is more than a link's 17, so the links meet them at every phase.
  // Plan entry 12 is a short burst whose last 8 data bytes are 0x00.
  function void plan_runs();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int lengths[2] = '{8, 16};
    int values[2] = '{8'h00, 8'hFF};
    int entry;
    int amplitude;
    int level;
    int kprime;
    int first;
    int length;
    run_place_e place;
    tb_burst f;
    tb_burst g;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), 16);
      amplitude = $urandom_range(850, 160);
      level = s % 2 == 0 ? -1 : 40;
      for (int k = 0; k < rounds; k++) begin
        entry = (k * active + s) % 13;
        if (entry == 12) begin
          f = failed_burst(s, 0, 40, amplitude + $urandom_range(amplitude / 8, 0), level);
          put_run(f, 32, 8, 8'h00);
          g = good_burst(s, amplitude + $urandom_range(amplitude / 8, 0), level);
          pair(s, f, g, "last 8 data bytes 0x00 of k' 40");
          continue;
        end
        place = run_place_e'(entry % 3);
        length = lengths[(entry / 3) % 2];
        kprime = place == RunAtStart ? 120 : $urandom_range(120, 100);
        first = place == RunAtStart ? 0 : place == RunAtEnd ? kprime - length : 48 + $urandom_range(20, 0);
        f = failed_burst(s, 0, kprime, amplitude + $urandom_range(amplitude / 8, 0), level);
        put_run(f, first, length, values[entry / 6]);
        g = good_burst(s, amplitude + $urandom_range(amplitude / 8, 0), level);
        pair(s, f, g, $sformatf("%0d bytes 0x%02h at %s", length, values[entry / 6], place.name()));
      end
    end
  endfunction

  // A link that passes on a run at the end of the data searches for a UW through the guard and the
  // good preamble. Both bursts share one carrier here, so the good preamble continues the run.
  function void plan_runs_end();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int amplitude;
    int level;
    int kprime;
    int code_rate;
    tb_burst f;
    tb_burst g;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), 16);
      amplitude = $urandom_range(850, 160);
      level = s % 2 == 0 ? -1 : 40;
      for (int k = 0; k < rounds; k++) begin
        code_rate = (k * active + s) % 5;
        kprime = $urandom_range(120, 100);
        f = failed_burst(s, code_rate, kprime, amplitude + $urandom_range(amplitude / 8, 0), level);
        put_run(f, kprime - 16, 16, (k * active + s) / 5 % 2 == 0 ? 8'h00 : 8'hFF);
        f.freq_micro = 0;
        g = good_burst(s, amplitude + $urandom_range(amplitude / 8, 0), level);
        g.freq_micro = 0;
        g.phase_mdeg = f.phase_mdeg;
        pair(s, f, g, $sformatf("last 16 data bytes 0x%02h at rate %0d, one carrier", f.data[0][kprime-1], code_rate));
      end
    end
  endfunction

  // Whole payloads of 0x00, whose RS parity is 0x00 too. Even channels send the carrier burst
  // with a bad header, so links pass on its payload and their searches hold into the good
  // preamble, and odd channels with a good header, after which search restarts at its end as
  // usual. The good burst must decode behind both.
  function void plan_carrier();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int amplitude;
    int level;
    tb_burst f;
    tb_burst g;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), 16);
      amplitude = $urandom_range(850, 160);
      level = (s / 2) % 2 == 0 ? -1 : 40;
      for (int k = 0; k < rounds; k++) begin
        f = failed_burst(s, $urandom_range(4, 0), $urandom_range(100, 40), amplitude + $urandom_range(amplitude / 8, 0),
                         level);
        foreach (f.data[c]) foreach (f.data[c][j]) f.data[c][j] = 0;
        if (s % 2 == 1) f.header_fault = HeaderIntact;
        g = good_burst(s, amplitude + $urandom_range(amplitude / 8, 0), level);
        pair(s, f, g, s % 2 == 0 ? "carrier payload, hdr_fail" : "carrier payload, ok");
      end
    end
  endfunction

  // Scheduled windows that open 64 or 117 symbols before the good preamble and last 128 or 1024
  // symbols, over the tail of a failed burst 20 or 10 dB stronger or 10 dB weaker. On odd
  // channels up to 5 the failed burst is detected in a slot window of its own that closes in its
  // header, on the others no window is open while it starts. The first round takes the cases of
  // the design review on channels 0, 2, 4 and 6.
  function void plan_windows();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int ratio_db[Slots] = '{20, 20, 10, 10, -10, -10, 20, 10};
    int shift[Slots] = '{0, 0, 1, 2, 1, 3, 1, 0};
    int opens[4] = '{64, 117, 64, 117};
    int lengths[4] = '{128, 128, 1024, 1024};
    int level;
    int amplitude;
    int good_qdb;
    int combination;
    real gain;
    tb_burst f;
    tb_burst g;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), 16);
      gain = 10.0 ** (ratio_db[s] / 20.0);
      good_qdb = s >= 6 ? -1 : ratio_db[s] > 0 ? 40 : 80;
      level = ratio_db[s] == 20 ? 100 : ratio_db[s] == 10 ? $urandom_range(260, 100) : $urandom_range(750, 300);
      for (int k = 0; k < rounds; k++) begin
        combination = (k + shift[s]) % 4;
        amplitude = level + $urandom_range(level / 8, 0);
        f = failed_burst(s, 0, $urandom_range(100, 60), int'(amplitude * gain),
                         good_qdb < 0 ? -1 : good_qdb + 4 * ratio_db[s]);
        f.rs_code = 0;
        f.freq_micro = (k + s) % 2 == 0 ? f.freq_limit_micro : -f.freq_limit_micro;
        g = good_burst(s, amplitude, good_qdb);
        pair(s, f, g, $sformatf("%0d dB, window from p-%0d for %0d symbols%s", ratio_db[s], opens[combination],
                                lengths[combination], s % 2 == 1 && s < 6 ? ", failed in a slot window" : ""),
             s % 2 == 1 && s < 6);
        window_lead[g.id] = opens[combination];
        window_length[g.id] = lengths[combination];
        if (s % 2 == 1 && s < 6) slot_length[g.id] = GuardSymbols + tb_tests_load::UwEndSymbols + 20;
      end
    end
  endfunction

  // A scheduled window that opens on a constant stretch of a hdr_fail payload at rate 1/2, with
  // no window open while that burst starts, so that its first detection passes the peak test on
  // the stretch and tracks. The good burst follows at minimum guard and the window stays open
  // past it. Each pair of channels, the even one noise-free and the odd one at 10 dB, takes the
  // next case in turn: the whole payload 0x00, then the last 24 data bytes 0x00 or 0xFF with the
  // good burst on the failed burst's carrier, continued in phase and symbol timing, or on its
  // own. The detection point lies on the constant symbols with the FFT window inside them. For a
  // run it lies 140 to 184 symbols before the run's last byte ends, and for the carrier payload
  // 140 to 300 symbols before the burst's last symbol, which puts the good UW past the search
  // limit of that link.
  function void plan_run_window();
    int rates[4] = '{64000, 512000, 128000, 256000};
    int values[5] = '{8'h00, 8'h00, 8'hFF, 8'hFF, 8'h00};
    bit shared[5] = '{1, 1, 0, 1, 0};
    int amplitude;
    int level;
    int kprime;
    int index;
    int entry;
    int first_constant;
    int last_constant;
    int open_symbol;
    int distance;
    bit one_carrier;
    real cycles;
    string what;
    tb_burst f;
    tb_burst g;
    for (int s = 0; s < active; s++) begin
      env.set_channel(s, rates[s%4], $urandom_range(3, 0), 16);
      amplitude = $urandom_range(850, 160);
      level = s % 2 == 0 ? -1 : 40;
      for (int k = 0; k < rounds; k++) begin
        index = k * ((active + 1) / 2) + s / 2;
        entry = index % 5;
        kprime = $urandom_range(120, 100);
        f = failed_burst(s, 0, kprime, amplitude + $urandom_range(amplitude / 8, 0), level);
        f.header_fault = HeaderBadCrc;
        if (entry == 0) put_run(f, 0, kprime, 8'h00);
        else put_run(f, kprime - RunWindowBytes, RunWindowBytes, values[entry]);
        one_carrier = entry == 0 ? (index / 5) % 2 == 0 : shared[entry];
        f.transmit();
        if (entry == 0) run_end_symbol[f.id] = f.payload_symbols;

        // The good burst continues the failed one's carrier across the guard
        g = good_burst(s, amplitude + $urandom_range(amplitude / 8, 0), level);
        g.depth = $urandom_range(4, 1);
        g.fill_payload();
        if (one_carrier) begin
          g.amplitude = f.amplitude;
          g.freq_micro = f.freq_micro;
          g.timing_step = f.timing_step;
          cycles = f.freq_micro * 1e-6 * (f.num_symbols() + f.guard_symbols);
          g.phase_mdeg = (f.phase_mdeg + int'(360000.0 * (cycles - $floor(cycles)))) % 360000;
        end

        // Burst symbol of the detection point, on the constant symbols
        if (entry == 0) begin
          distance = $urandom_range(300, 140);
          open_symbol = f.num_symbols() - 1 - distance;
          what = $sformatf("payload 0x00, window from %0d symbols before its end", distance);
        end else begin
          first_constant = tb_tests_load::HeaderEndSymbols + 8 * (kprime - RunWindowBytes) + EncoderSymbols + RunEdgeSymbols;
          last_constant = tb_tests_load::HeaderEndSymbols + 8 * kprime - 1 - RunEdgeSymbols;
          open_symbol = $urandom_range(last_constant - LinkSamples / 4 - 1, first_constant);
          what = $sformatf("last %0d data bytes 0x%02h, window from %0d symbols before the run's end", RunWindowBytes,
                           values[entry], tb_tests_load::HeaderEndSymbols + 8 * kprime - open_symbol);
        end
        window_start[g.id] = 4 * open_symbol;
        if (one_carrier) what = {what, ", one carrier"};
        else what = {what, ", own carriers"};
        pair(s, f, g, what, 0);
      end
    end
  endfunction

  // Runs

  task run();
    bit scheduled = name == "chain_windows" || name == "chain_run_window";
    case (name)
      "chain_runs": plan_runs();
      "chain_runs_end": plan_runs_end();
      "chain_carrier": plan_carrier();
      "chain_windows": plan_windows();
      "chain_run_window": plan_run_window();
      default: env.fail_now({"unknown test ", name});
    endcase
    setup_thresholds();
    for (int s = 0; s < active; s++) begin
      load.setup(s, thresholds[s], !scheduled);
      stream_base[s] = env.driver.queued[s];
      if (scheduled) continue;
      foreach (failed[s][k]) begin
        render_pair(s, k);
        dump(s, good[s][k]);
      end
      gap(s, 4 * TailSymbols, load.sigma_of(good[s][$]));
      push_rest(s);
      launched[s] = good[s].size();
    end
    env.driver.min_gap = 9 * active;
    env.driver.max_gap = 12 * active;
    serve();
    drain();
    for (int s = 0; s < active; s++) begin
      foreach (good[s][k]) check_pair(s, k);
      check_channel(s);
    end
    $display("CHAIN %s: %0d of %0d pairs failed", name, failed_pairs, active * rounds);
  endtask

endclass
