// Reference model and scoreboard

typedef enum int {
  StatusOk = 0,
  StatusRsFail = 1,
  StatusHdrFail = 2,
  StatusTruncated = 3
} status_e;

class tb_expect;

  tb_burst burst;
  status_e status;
  bit [31:0] header;
  int byte_count;
  int unsigned bytes[$];
  int corrected[8];
  bit exact_corrections;
  bit check_measurements = 1;
  bit check_esn0 = 1;
  bit check_latency = 1;
  int rotation = -1;

  // Filled by the scoreboard when the report arrives
  tb_report received;

endclass

class tb_model;

  static function tb_expect predict(tb_burst b);
    tb_expect e = new();
    int unsigned decoded[];
    int unsigned received[];
    int count;

    e.burst = b;
    e.header = b.header_word;
    e.exact_corrections = b.noise_free;
    foreach (e.corrected[c]) e.corrected[c] = 0;

    if (!b.header_valid()) begin
      e.status = StatusHdrFail;
      e.byte_count = 0;
      e.check_latency = 0;
      return e;
    end

    if (b.carrier_drop_symbol >= 0) begin
      e.status = StatusTruncated;
      e.byte_count = 0;
      e.check_esn0 = 0;
      e.check_latency = 0;
      if (b.carrier_drop_symbol < PreambleSymbols + UwSymbols + HeaderSymbols) e.header = '0;
      return e;
    end

    // Outer decode of what was sent, the inner code being error-free on a clean channel
    e.status = StatusOk;
    e.byte_count = b.depth * b.kprime;
    for (int c = 0; c < b.depth; c++) begin
      received = b.sent[c];
      if (b.noise_free) begin
        count = tb_rs::decode(b.t(), received, decoded);
      end else begin
        count = 0;
        decoded = new[received.size()];
        foreach (b.data[c][j]) decoded[j] = b.data[c][j];
      end
      if (count < 0) begin
        e.status = StatusRsFail;
        e.corrected[c] = 8'hFF;
      end else begin
        e.corrected[c] = count;
      end
      for (int j = 0; j < b.kprime; j++) e.bytes.push_back(decoded[j]);
    end
    return e;
  endfunction

  // Modified Cramer-Rao bound of a data-aided timing estimate over the UW, in symbols squared
  static function real toa_mcrb(real esn0_db);
    real rolloff = 0.35;
    real pi = 3.141592653589793;
    real xi = 1.0 / 12.0 + rolloff ** 2 * (0.25 - 2.0 / pi ** 2);
    return 1.0 / (8.0 * pi ** 2 * xi * UwSymbols * 10.0 ** (esn0_db / 10.0));
  endfunction

endclass

class tb_scoreboard;

  tb_expect pending[32][$];
  int expected_total;
  int compared;
  int latency_checked;
  int payload_checked;
  int measurement_checked;
  bit check_latency = 1;
  longint worst_latency = -1;
  real toa_error_sum[int];
  real toa_error_squares[int];
  int toa_error_count[int];
  int rotations_seen[4];
  tb_report history[$];

  function void expect_report(tb_expect e);
    pending[e.burst.channel].push_back(e);
    expected_total++;
  endfunction

  function void forget_all();
    expected_total -= outstanding();
    for (int c = 0; c < 32; c++) pending[c].delete();
  endfunction

  function int outstanding();
    outstanding = 0;
    for (int c = 0; c < 32; c++) outstanding += pending[c].size();
  endfunction

  function void mismatch(tb_expect e, string check, string what, longint seen, longint wanted);
    tb_log::error($sformatf("burst %0d ch %0d: %s is %0d, expected %0d", e.burst.id, e.burst.channel, what, seen,
                            wanted), $sformatf("%s burst %0d", check, e.burst.id));
  endfunction

  virtual function void check(tb_report r);
    tb_expect e;
    tb_burst b;
    bit [31:0] header;
    real toa_error;
    real freq_error;
    real esn0;
    longint latency;
    int errors_before = tb_log::errors;

    history.push_back(r);
    if (pending[r.channel()].size() == 0) begin
      tb_log::error($sformatf("unexpected report: %s", r.describe()), $sformatf("unexpected ch %0d", r.channel()));
      return;
    end
    e = pending[r.channel()].pop_front();
    b = e.burst;
    e.received = r;
    compared++;

    // Burst order within the channel
    foreach (pending[r.channel()][k]) begin
      if (!pending[r.channel()][k].check_measurements) continue;
      if (real'(r.toa()) - pending[r.channel()][k].burst.toa_true < 16.0 &&
          real'(r.toa()) - pending[r.channel()][k].burst.toa_true > -16.0 &&
          (real'(r.toa()) - b.toa_true >= 16.0 || real'(r.toa()) - b.toa_true <= -16.0)) begin
        tb_log::error($sformatf("ch %0d: report of burst %0d arrived before that of burst %0d", r.channel(),
                                pending[r.channel()][k].burst.id, b.id), $sformatf("order burst %0d", b.id));
      end
    end

    // Fields known exactly
    if (r.status() != int'(e.status)) mismatch(e, "status", "status", r.status(), e.status);
    header = e.header;
    if (r.rate() != header[31:29]) mismatch(e, "header", "inner rate", r.rate(), header[31:29]);
    if (r.rs_code() != header[28]) mismatch(e, "header", "RS code", r.rs_code(), header[28]);
    if (r.kprime() != header[27:20]) mismatch(e, "header", "k'", r.kprime(), header[27:20]);
    if (r.depth() != header[19:17] + 1 && !(e.status == StatusTruncated && header == 0)) begin
      mismatch(e, "header", "depth", r.depth(), header[19:17] + 1);
    end
    if (e.status == StatusTruncated && header == 0 && r.depth() != 0) mismatch(e, "header", "depth", r.depth(), 0);
    if (r.spare() != header[16:0]) mismatch(e, "header", "spare", r.spare(), header[16:0]);
    if (r.byte_count() != e.byte_count) mismatch(e, "payload", "byte count", r.byte_count(), e.byte_count);
    if (r.beat[0][7:5] != 0 || r.beat[0][47:45] != 0 || r.beat[1][63:52] != 0 || r.beat[2][63:48] != 0) begin
      tb_log::error($sformatf("burst %0d: unlisted report bits set", b.id), $sformatf("bits burst %0d", b.id));
    end
    if (e.rotation >= 0 && r.rotation() != e.rotation) mismatch(e, "rotation", "rotation", r.rotation(), e.rotation);
    rotations_seen[r.rotation()]++;

    // Codeword outcomes
    for (int c = 0; c < 8; c++) begin
      if (c >= b.depth || e.status inside {StatusHdrFail, StatusTruncated}) begin
        if (r.corrected(c) != 0) mismatch(e, "corrected", $sformatf("corrected count %0d", c), r.corrected(c), 0);
      end else if (e.exact_corrections) begin
        if (r.corrected(c) != e.corrected[c]) mismatch(e, "corrected", $sformatf("corrected count %0d", c), r.corrected(c), e.corrected[c]);
      end else if (r.corrected(c) > b.t() && r.corrected(c) != 8'hFF) begin
        mismatch(e, "corrected", $sformatf("corrected count %0d above t", c), r.corrected(c), b.t());
      end
    end

    // Payload bytes
    if (r.bytes.size() != e.bytes.size()) begin
      mismatch(e, "payload", "payload length", r.bytes.size(), e.bytes.size());
    end else begin
      foreach (e.bytes[j]) begin
        if (r.bytes[j] != e.bytes[j]) begin
          mismatch(e, "payload", $sformatf("payload byte %0d", j), r.bytes[j], e.bytes[j]);
          break;
        end
      end
      payload_checked++;
    end

    // Measurements
    if (e.check_measurements) begin
      toa_error = real'(r.toa()) - b.toa_true;
      if (toa_error > 16.0 || toa_error < -16.0) begin
        tb_log::error($sformatf("burst %0d: TOA %0d is %0.2f/64 symbol from the true %0.2f", b.id, r.toa(),
                                toa_error, b.toa_true), $sformatf("toa burst %0d", b.id));
      end
      if (!b.noise_free) begin
        toa_error_sum[b.esn0_qdb] += toa_error;
        toa_error_squares[b.esn0_qdb] += toa_error ** 2;
        toa_error_count[b.esn0_qdb]++;
      end
      if (!(e.status == StatusTruncated && e.header == 0)) begin
        freq_error = real'(r.freq_hz()) - b.freq_micro * 1e-6 * b.sym_rate;
        if (freq_error > 0.005 * b.sym_rate || freq_error < -0.005 * b.sym_rate) begin
          tb_log::error($sformatf("burst %0d: frequency %0d Hz, expected %0.1f Hz", b.id, r.freq_hz(),
                                  b.freq_micro * 1e-6 * b.sym_rate), $sformatf("frequency burst %0d", b.id));
        end
      end
      if (e.check_esn0) begin
        esn0 = r.esn0_qdb() / 4.0;
        if (b.noise_free || b.esn0_db() > 20.0) begin
          if (esn0 < 18.0) begin
            tb_log::error($sformatf("burst %0d: Es/N0 %0.2f dB, expected at least 18 dB", b.id, esn0),
                          $sformatf("esn0 burst %0d", b.id));
          end
        end else if (esn0 > b.esn0_db() + 1.5 || esn0 < b.esn0_db() - 1.5) begin
          tb_log::error($sformatf("burst %0d: Es/N0 %0.2f dB, sent %0.2f dB", b.id, esn0, b.esn0_db()),
                        $sformatf("esn0 burst %0d", b.id));
        end
      end
      measurement_checked++;
    end

    // Latency from the last sample with tready held high
    if (check_latency && e.check_latency) begin
      if (b.last_sample_cycle < 0) begin
        tb_log::error($sformatf("burst %0d: report arrived before its last sample was sent", b.id),
                      $sformatf("latency burst %0d", b.id));
      end else begin
        latency = r.first_valid_cycle - b.last_sample_cycle;
        if (latency > worst_latency) worst_latency = latency;
        if (latency > 23000) begin
          tb_log::error($sformatf("burst %0d: report latency %0d cycles", b.id, latency),
                        $sformatf("latency burst %0d", b.id));
        end
        latency_checked++;
      end
    end

    tb_log::note($sformatf("report for burst %0d: %s corrected %016h toa error %0.2f timing %0d", b.id,
                           r.describe(), r.beat[3], real'(r.toa()) - b.toa_true, b.timing_step));
    if (tb_log::errors != errors_before) begin
      tb_log::note($sformatf("  sent     %s", b.describe()));
      tb_log::note($sformatf("  received %s", r.describe()));
    end
  endfunction

  function real toa_rms(int esn0_qdb);
    if (toa_error_count[esn0_qdb] == 0) return -1.0;
    return $sqrt(toa_error_squares[esn0_qdb] / toa_error_count[esn0_qdb]);
  endfunction

endclass
