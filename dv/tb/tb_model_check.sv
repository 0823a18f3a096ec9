// Dumps transmitter, RS and channelizer output for the Python cross-checks
// verilator lint_off WIDTHTRUNC

module tb_model_check;

  import tb_pkg::*;

  function automatic string hex_bytes(const ref int unsigned values[]);
    string text = "";
    foreach (values[j]) text = {text, $sformatf("%02h", values[j])};
    return text;
  endfunction

  function automatic string symbol_bits(tb_burst b);
    string text = "";
    foreach (b.sym_i[k]) text = {text, b.sym_i[k] ? "1" : "0", b.sym_q[k] ? "1" : "0"};
    return text;
  endfunction

  task automatic dump_bursts(int count);
    int file = $fopen("bursts.txt", "w");
    int codewords = $fopen("codewords.txt", "w");
    tb_burst b;
    int unsigned clean[];
    string data;
    for (int n = 0; n < count; n++) begin
      b = new();
      b.max_depth = 8;
      if (!b.randomize() with {kprime <= 40 || n % 8 == 0;}) $fatal(1, "randomize");
      if (n % 5 == 4) b.header_fault = header_fault_e'(1 + n % 4);
      b.transmit();
      data = "";
      foreach (b.data[c]) begin
        data = {data, hex_bytes(b.data[c])};
        tb_rs::encode(b.t(), b.data[c], clean);
        $fdisplay(codewords, "%0d %0d %s", b.t(), b.kprime, hex_bytes(clean));
      end
      $fdisplay(file, "%0d %0d %0d %0d %0d %0d %0d %08h %02h %s %s", b.id, b.rate, b.rs_code, b.kprime, b.depth,
                b.spare, b.uw_select, b.header_word, b.header_crc, data, symbol_bits(b));
    end
    $fclose(file);
    $fclose(codewords);
  endtask

  task automatic dump_decodes(int count);
    int file = $fopen("decodes.txt", "w");
    int unsigned data[];
    int unsigned codeword[];
    int unsigned received[];
    int unsigned corrected[];
    int t;
    int errors;
    int position;
    int result;
    bit used[];
    for (int n = 0; n < count; n++) begin
      t = (n % 2 == 0) ? 16 : 8;
      data = new[$urandom_range(255 - 2 * t, 1)];
      foreach (data[j]) data[j] = $urandom_range(255, 0);
      tb_rs::encode(t, data, codeword);
      received = codeword;
      errors = $urandom_range(t + 3, 0);
      if (errors > received.size()) errors = received.size();
      used = new[received.size()];
      for (int e = 0; e < errors; e++) begin
        do position = $urandom_range(received.size() - 1, 0); while (used[position]);
        used[position] = 1;
        received[position] ^= $urandom_range(255, 1);
      end
      result = tb_rs::decode(t, received, corrected);
      $fdisplay(file, "%0d %0d %0d %s %s %s", t, data.size(), result, hex_bytes(codeword), hex_bytes(received),
                hex_bytes(corrected));
    end
    $fclose(file);
  endtask

  task automatic dump_samples(int count, bit noisy, bit before_filter = 0);
    string name = {before_filter ? "filtered_" : "", noisy ? "noise.txt" : "samples.txt"};
    int file = $fopen(name, "w");
    tb_burst b;
    bit [31:0] words[$];
    bit [31:0] quiet[$];
    string line;
    for (int n = 0; n < count; n++) begin
      b = new();
      b.max_depth = 2;
      b.freq_limit_micro = 250000;
      if (!b.randomize() with {
            kprime <= 12;
            noise_free == !noisy;
            esn0_qdb inside {[24 : 60]};
            amplitude inside {[128 : 700]};
          }) begin
        $fatal(1, "randomize");
      end
      if (noisy) b.amplitude = 200;
      b.carrier_before_filter = before_filter;
      b.transmit();
      words.delete();
      tb_channel::render(b, 1000 * n, words);
      line = $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0.6f %0d %s", b.lead_symbols, b.guard_symbols, b.freq_micro,
                       b.phase_mdeg, b.timing_step, b.amplitude, b.noise_free, b.esn0_qdb, b.toa_true,
                       b.last_sample_index, symbol_bits(b));
      $fdisplay(file, "%s", line);
      line = "";
      foreach (words[k]) line = {line, $sformatf("%08h", words[k])};
      $fdisplay(file, "%s", line);
      if (noisy) begin
        b.noise_free = 1;
        quiet.delete();
        tb_channel::render(b, 1000 * n, quiet);
        line = "";
        foreach (quiet[k]) line = {line, $sformatf("%08h", quiet[k])};
        $fdisplay(file, "%s", line);
      end
    end
    $fclose(file);
  endtask

  initial begin
    dump_bursts(60);
    dump_decodes(400);
    dump_samples(6, 0);
    dump_samples(6, 1);
    dump_samples(6, 0, 1);
    dump_samples(6, 1, 1);
    $display("dumped");
    $finish;
  end

endmodule
