// Burst transaction and transmitter

localparam int PreambleSymbols = 256;
localparam int UwSymbols = 64;
localparam int HeaderSymbols = 46;
localparam int UwLastSymbol = PreambleSymbols + UwSymbols - 1;

localparam bit [127:0] UwPatterns[4] = '{
    128'hab21157a2776f66a70887c31234cdbab,
    128'h464fde2cc82c35abc31fc5fc440d9f44,
    128'h33e055da6898e5c16f2c92bbec598335,
    128'h586e4bfc8e815c31253e6a25e37d0ba6
};

typedef enum int {
  HeaderIntact,
  HeaderBadCrc,
  HeaderBadRate,
  HeaderBadKprime,
  HeaderBadDepth
} header_fault_e;

class tb_burst;

  static int unsigned count;
  int unsigned id;

  // Set by the test before randomize
  int max_depth = 8;
  int freq_limit_micro = 125000;

  rand bit [4:0] channel;
  rand int unsigned sym_rate;
  rand int unsigned rate;
  rand bit rs_code;
  rand int unsigned kprime;
  rand int unsigned depth;
  rand bit [16:0] spare;
  rand int freq_micro;
  rand int unsigned phase_mdeg;
  rand int unsigned timing_step;
  rand bit noise_free;
  rand int unsigned esn0_qdb;
  rand int unsigned amplitude;
  rand bit [1:0] uw_select;
  rand int unsigned lead_symbols;
  rand int unsigned guard_symbols;
  rand int unsigned noise_seed;

  constraint c_format {
    sym_rate inside {[64000 : 512000]};
    rate <= 4;
    kprime >= 1;
    rs_code == 0 -> kprime <= 223;
    rs_code == 1 -> kprime <= 239;
    depth >= 1;
    depth <= max_depth;
  }

  constraint c_channel {
    freq_micro >= -freq_limit_micro;
    freq_micro <= freq_limit_micro;
    phase_mdeg < 360000;
    timing_step < 4096;
    esn0_qdb inside {[16 : 120]};
    amplitude inside {[128 : 1024]};
    lead_symbols inside {[16 : 64]};
    guard_symbols inside {[8 : 32]};
  }

  // Payload and injected faults
  int unsigned data[][];
  int byte_errors[];
  header_fault_e header_fault = HeaderIntact;
  int carrier_drop_symbol = -1;
  int uw_rotation = 0;

  // Carrier and noise ahead of the receive filter instead of after the pulse shaping
  bit carrier_before_filter = 0;

  // A fixed case seeds the channel's noise from noise_seed alone, so that its generator script
  // reproduces the samples
  bit noise_from_seed = 0;
  // A case file can also fix the noise generator's whole key, so that a model renders the same
  // samples
  longint unsigned fixed_noise_key = 0;

  // Transmitter output
  bit [31:0] header_word;
  bit [7:0] header_crc;
  int unsigned sent[][];
  bit sym_i[$];
  bit sym_q[$];
  int payload_symbols;

  // Placement in the channel's sample stream
  longint first_index;
  longint last_sample_index;
  real toa_true;
  int segment_samples;
  longint last_sample_cycle = -1;
  bit in_window = 1;

  function new();
    id = count++;
  endfunction

  function void post_randomize();
    fill_payload();
  endfunction

  function void fill_payload();
    data = new[depth];
    foreach (data[c]) begin
      data[c] = new[kprime];
      foreach (data[c][j]) data[c][j] = $urandom_range(255, 0);
    end
    byte_errors = new[depth];
    foreach (byte_errors[c]) byte_errors[c] = 0;
  endfunction

  function int t();
    return rs_code ? 8 : 16;
  endfunction

  function int codeword_bytes();
    return kprime + 2 * t();
  endfunction

  function longint unsigned noise_key();
    if (fixed_noise_key != 0) return fixed_noise_key;
    return noise_from_seed ? longint'(noise_seed) : longint'(noise_seed) ^ (longint'(id) << 32);
  endfunction

  function real esn0_db();
    return esn0_qdb / 4.0;
  endfunction

  function string describe();
    return $sformatf(
        "burst %0d ch %0d rate %0d rs %0d k' %0d I %0d f %0d ppm phase %0d mdeg timing %0d/1024 %s amp %0d uw %0d",
        id, channel, rate, rs_code, kprime, depth, freq_micro, phase_mdeg, timing_step,
        noise_free ? "noise-free" : $sformatf("%0.2f dB", esn0_db()), amplitude, uw_select);
  endfunction

  function bit header_valid();
    return header_fault == HeaderIntact;
  endfunction

  // Header fields as the receiver will decode them
  function bit [31:0] header_sent();
    bit [2:0] field_rate = rate[2:0];
    bit [7:0] field_kprime = kprime[7:0];
    bit [2:0] field_depth = 3'(depth - 1);
    case (header_fault)
      HeaderBadRate: field_rate = 3'(5 + noise_seed % 3);
      HeaderBadKprime: field_kprime = (noise_seed % 2 == 0) ? 8'd0 : (rs_code ? 8'd240 : 8'd224);
      HeaderBadDepth: begin
        if (max_depth < 8) field_depth = 3'(max_depth + noise_seed % (8 - max_depth));
        else field_rate = 3'd7;
      end
      default: ;
    endcase
    return {field_rate, rs_code, field_kprime, field_depth, spare};
  endfunction

  // Byte errors go on random distinct positions of the sent codeword, before the inner code
  function void inject_errors();
    int position;
    bit used[];
    foreach (sent[c]) begin
      used = new[sent[c].size()];
      for (int e = 0; e < byte_errors[c]; e++) begin
        do position = $urandom_range(sent[c].size() - 1, 0); while (used[position]);
        used[position] = 1;
        sent[c][position] ^= $urandom_range(255, 1);
      end
    end
  endfunction

  function void push_coded(const ref bit_queue_t coded);
    for (int n = 0; n < coded.size(); n += 2) begin
      sym_i.push_back(coded[n]);
      sym_q.push_back(n + 1 < coded.size() ? coded[n+1] : 1'b0);
    end
  endfunction

  function void transmit();
    bit_queue_t bits;
    bit_queue_t coded;
    int unsigned codeword[];
    int n;

    sym_i.delete();
    sym_q.delete();

    // Preamble and UW
    for (int k = 0; k < PreambleSymbols; k++) begin
      sym_i.push_back(0);
      sym_q.push_back(0);
    end
    for (int k = 0; k < UwSymbols; k++) begin
      sym_i.push_back(UwPatterns[uw_select][127-2*k]);
      sym_q.push_back(UwPatterns[uw_select][126-2*k]);
    end

    // Header
    header_word = header_sent();
    header_crc = tb_crc8(header_word);
    if (header_fault == HeaderBadCrc) header_crc ^= 8'(1 << (noise_seed % 8));
    for (int i = 31; i >= 0; i--) bits.push_back(header_word[i]);
    for (int i = 7; i >= 0; i--) bits.push_back(header_crc[i]);
    repeat (6) bits.push_back(0);
    tb_conv::encode(bits, 0, coded);
    push_coded(coded);

    // Payload
    sent = new[depth];
    foreach (sent[c]) begin
      tb_rs::encode(t(), data[c], codeword);
      sent[c] = codeword;
    end
    inject_errors();
    bits.delete();
    coded.delete();
    n = codeword_bytes();
    for (int j = 0; j < depth * n; j++) begin
      for (int i = 7; i >= 0; i--) bits.push_back(sent[j%depth][j/depth][i]);
    end
    repeat (6) bits.push_back(0);
    tb_conv::encode(bits, rate, coded);
    if (coded.size() != tb_conv::coded_length(bits.size(), rate)) begin
      $fatal(1, "coded length %0d disagrees with the formula", coded.size());
    end
    payload_symbols = (coded.size() + 1) / 2;
    push_coded(coded);
  endfunction

  function int num_symbols();
    return sym_i.size();
  endfunction

  // Data bytes of 0xAA at rate 1/2 make both rails alternate, because the code turns alternating
  // input bits into equal alternating X and Y. One run of 16 bytes in four stays random unless
  // every_byte is set.
  function void alternate_payload(bit every_byte = 0);
    foreach (data[c]) begin
      foreach (data[c][k]) begin
        if (every_byte || (k / 16) % 4 != 3) data[c][k] = 8'hAA;
      end
    end
  endfunction

  function longint preamble_start();
    return first_index + 4 * lead_symbols;
  endfunction

endclass
