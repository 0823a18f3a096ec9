// Channelizer output model

class tb_random;

  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E3779B97F4A7C15 + 64'h2545F4914F6CDD1D;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  function real uniform();
    return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.141592653589793 * uniform());
  endfunction

endclass

class tb_channel;

  localparam real Pi = 3.141592653589793;
  localparam real Rolloff = 0.35;
  localparam int PulseSpan = 12;
  localparam int NoiseSpan = 8;

  // Raised cosine, t in symbols
  static function real raised_cosine(real t);
    real denominator = 1.0 - (2.0 * Rolloff * t) ** 2;
    real sinc;
    if (t == 0.0) return 1.0;
    if (denominator < 1e-9 && denominator > -1e-9) begin
      return Pi / 4.0 * $sin(Pi / (2.0 * Rolloff)) / (Pi / (2.0 * Rolloff));
    end
    sinc = $sin(Pi * t) / (Pi * t);
    return sinc * $cos(Pi * Rolloff * t) / denominator;
  endfunction

  // Root raised cosine, t in symbols, unnormalized
  static function real root_raised_cosine(real t);
    real b = Rolloff;
    if (t == 0.0) return 1.0 - b + 4.0 * b / Pi;
    if ((4.0 * b * t) ** 2 > 1.0 - 1e-12 && (4.0 * b * t) ** 2 < 1.0 + 1e-12) begin
      return b / $sqrt(2.0) * ((1.0 + 2.0 / Pi) * $sin(Pi / (4.0 * b)) + (1.0 - 2.0 / Pi) * $cos(Pi / (4.0 * b)));
    end
    return ($sin(Pi * t * (1.0 - b)) + 4.0 * b * t * $cos(Pi * t * (1.0 + b))) /
        (Pi * t * (1.0 - (4.0 * b * t) ** 2));
  endfunction

  static function void noise_taps(output real taps[]);
    real energy = 0.0;
    taps = new[8*NoiseSpan+1];
    foreach (taps[m]) begin
      taps[m] = root_raised_cosine((m - 4 * NoiseSpan) / 4.0);
      energy += taps[m] ** 2;
    end
    foreach (taps[m]) taps[m] /= $sqrt(energy);
  endfunction

  static function int saturate(real value);
    real rounded = $floor(value + 0.5);
    if (rounded > 2047.0) return 2047;
    if (rounded < -2048.0) return -2048;
    return int'(rounded);
  endfunction

  // Renders a burst with its lead and guard into samples and stamps the burst with its true
  // TOA and last sample. first_index is the channel's count of the segment's first sample.
  static function void render(tb_burst b, longint first_index, ref bit [31:0] words[$]);
    tb_random random = new(b.noise_key != 0 ? b.noise_key :
                            longint'(b.noise_seed) ^ (longint'(b.id) << 32));
    real taps[];
    real pulse_i[];
    real pulse_q[];
    real white_i[];
    real white_q[];
    real offset;
    real t0;
    real frequency;
    real phase;
    real sigma;
    real value_i;
    real value_q;
    real turned_i;
    real turned_q;
    real swap;
    real noise_i;
    real noise_q;
    real theta;
    int symbols = b.num_symbols();
    int total;
    int base;
    int first_symbol;
    int last_symbol;
    int sample_i;
    int sample_q;
    bit [3:0] junk_i;
    bit [3:0] junk_q;

    if (b.carrier_before_filter) begin
      render_before_filter(b, first_index, words);
      return;
    end

    total = 4 * (b.lead_symbols + symbols + b.guard_symbols);
    offset = (b.timing_step + 0.5) / 1024.0;
    t0 = 4.0 * b.lead_symbols + offset;
    frequency = b.freq_micro * 1e-6;
    phase = 2.0 * Pi * b.phase_mdeg / 360000.0;
    sigma = b.noise_free ? 0.0 : b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));

    // Pulse tables indexed by sample distance plus the span
    pulse_i = new[8*PulseSpan+1];
    pulse_q = new[8*PulseSpan+1];
    foreach (pulse_i[m]) begin
      pulse_i[m] = raised_cosine((m - 4 * PulseSpan - offset) / 4.0);
      pulse_q[m] = raised_cosine((m - 4 * PulseSpan - offset - 2.0) / 4.0);
    end

    // Coloured noise
    noise_taps(taps);
    white_i = new[total+taps.size()];
    white_q = new[total+taps.size()];
    foreach (white_i[n]) begin
      white_i[n] = sigma * random.gaussian();
      white_q[n] = sigma * random.gaussian();
    end

    for (int n = 0; n < total; n++) begin
      base = n - 4 * b.lead_symbols;
      first_symbol = (base - 4 * PulseSpan + 3) / 4;
      if (base - 4 * PulseSpan + 3 < 0) first_symbol = 0;
      last_symbol = (base + 4 * PulseSpan) / 4;
      if (base + 4 * PulseSpan < 0) last_symbol = -1;
      if (last_symbol > symbols - 1) last_symbol = symbols - 1;
      if (b.carrier_drop_symbol >= 0 && last_symbol > b.carrier_drop_symbol - 1) begin
        last_symbol = b.carrier_drop_symbol - 1;
      end

      // Signal on both rails, everything after the preamble turned by uw_rotation quarter turns
      value_i = 0.0;
      value_q = 0.0;
      turned_i = 0.0;
      turned_q = 0.0;
      for (int k = first_symbol; k <= last_symbol; k++) begin
        if (base - 4 * k + 4 * PulseSpan >= 0 && base - 4 * k + 4 * PulseSpan <= 8 * PulseSpan) begin
          if (k < PreambleSymbols) begin
            value_i += (b.sym_i[k] ? -1.0 : 1.0) * pulse_i[base-4*k+4*PulseSpan];
            value_q += (b.sym_q[k] ? -1.0 : 1.0) * pulse_q[base-4*k+4*PulseSpan];
          end else begin
            turned_i += (b.sym_i[k] ? -1.0 : 1.0) * pulse_i[base-4*k+4*PulseSpan];
            turned_q += (b.sym_q[k] ? -1.0 : 1.0) * pulse_q[base-4*k+4*PulseSpan];
          end
        end
      end
      for (int quarter = 0; quarter < b.uw_rotation % 4; quarter++) begin
        swap = turned_i;
        turned_i = -turned_q;
        turned_q = swap;
      end
      value_i = b.amplitude * (value_i + turned_i);
      value_q = b.amplitude * (value_q + turned_q);

      // Carrier
      theta = 2.0 * Pi * frequency * (n - t0) / 4.0 + phase;
      noise_i = 0.0;
      noise_q = 0.0;
      if (sigma > 0.0) begin
        foreach (taps[m]) begin
          noise_i += taps[m] * white_i[n+m];
          noise_q += taps[m] * white_q[n+m];
        end
      end
      sample_i = saturate(value_i * $cos(theta) - value_q * $sin(theta) + noise_i);
      sample_q = saturate(value_i * $sin(theta) + value_q * $cos(theta) + noise_q);

      // Unused lane bits carry junk because the block must ignore them
      junk_i = 4'(random.next());
      junk_q = 4'(random.next());
      words.push_back({junk_q, 12'(sample_q), junk_i, 12'(sample_i)});
    end

    b.first_index = first_index;
    b.segment_samples = total;
    b.toa_true = 16.0 * (first_index + t0 + 4.0 * UwLastSymbol);
    b.last_sample_index = first_index + longint'($floor(t0 + 4.0 * (symbols - 1) + 2.0 + 0.5));
  endfunction

  // Root-raised-cosine pulses, then the carrier and white noise, then the receive filter. Both
  // filters have unit energy on the sample grid and span PulseSpan symbols, so at zero offset the
  // samples match render and the noise has the same variance. Away from zero the filter cuts
  // into the band and leaks each rail into the other.
  static function void render_before_filter(tb_burst b, longint first_index, ref bit [31:0] words[$]);
    tb_random random = new(b.noise_key != 0 ? b.noise_key :
                            longint'(b.noise_seed) ^ (longint'(b.id) << 32));
    int span = 4 * PulseSpan;
    int symbols = b.num_symbols();
    int total = 4 * (b.lead_symbols + symbols + b.guard_symbols);
    int length = total + 2 * span;
    int count = symbols;
    real offset = (b.timing_step + 0.5) / 1024.0;
    real t0 = 4.0 * b.lead_symbols + offset;
    real frequency = b.freq_micro * 1e-6;
    real phase = 2.0 * Pi * b.phase_mdeg / 360000.0;
    real sigma = b.noise_free ? 0.0 : b.amplitude / $sqrt(10.0 ** (b.esn0_db() / 10.0));
    real scale = 0.0;
    real receive[];
    real pulse_i[];
    real pulse_q[];
    real sent_i[];
    real sent_q[];
    real part_i;
    real part_q;
    real swap;
    real theta;
    real value_i;
    real value_q;
    int j;

    // Filter tables, indexed by sample distance plus the span
    receive = new[2*span+1];
    pulse_i = new[2*span+1];
    pulse_q = new[2*span+1];
    foreach (receive[m]) begin
      receive[m] = root_raised_cosine((m - span) / 4.0);
      scale += receive[m] ** 2;
    end
    scale = $sqrt(scale);
    foreach (receive[m]) begin
      receive[m] /= scale;
      pulse_i[m] = root_raised_cosine((m - span - offset) / 4.0) / scale;
      pulse_q[m] = root_raised_cosine((m - span - offset - 2.0) / 4.0) / scale;
    end

    // Transmitted pulses. Entry j holds segment sample j - span.
    if (b.carrier_drop_symbol >= 0 && b.carrier_drop_symbol < count) count = b.carrier_drop_symbol;
    sent_i = new[length];
    sent_q = new[length];
    for (int k = 0; k < count; k++) begin
      foreach (pulse_i[m]) begin
        part_i = (b.sym_i[k] ? -1.0 : 1.0) * pulse_i[m];
        part_q = (b.sym_q[k] ? -1.0 : 1.0) * pulse_q[m];
        if (k >= PreambleSymbols) begin
          for (int quarter = 0; quarter < b.uw_rotation % 4; quarter++) begin
            swap = part_i;
            part_i = -part_q;
            part_q = swap;
          end
        end
        j = 4 * b.lead_symbols + 4 * k + m;
        sent_i[j] += part_i;
        sent_q[j] += part_q;
      end
    end

    // Carrier and white noise
    foreach (sent_i[n]) begin
      theta = 2.0 * Pi * frequency * (n - span - t0) / 4.0 + phase;
      value_i = b.amplitude * (sent_i[n] * $cos(theta) - sent_q[n] * $sin(theta));
      value_q = b.amplitude * (sent_i[n] * $sin(theta) + sent_q[n] * $cos(theta));
      sent_i[n] = value_i + sigma * random.gaussian();
      sent_q[n] = value_q + sigma * random.gaussian();
    end

    // Receive filter, with junk in the unused lane bits as in render
    for (int n = 0; n < total; n++) begin
      value_i = 0.0;
      value_q = 0.0;
      foreach (receive[m]) begin
        value_i += receive[m] * sent_i[n+m];
        value_q += receive[m] * sent_q[n+m];
      end
      words.push_back({4'(random.next()), 12'(saturate(value_q)), 4'(random.next()), 12'(saturate(value_i))});
    end

    b.first_index = first_index;
    b.segment_samples = total;
    b.toa_true = 16.0 * (first_index + t0 + 4.0 * UwLastSymbol);
    b.last_sample_index = first_index + longint'($floor(t0 + 4.0 * (symbols - 1) + 2.0 + 0.5));
  endfunction

  // Silence or noise for gaps and idle channels
  static function void render_gap(int samples, real sigma, longint unsigned seed, ref bit [31:0] words[$]);
    tb_random random = new(seed);
    for (int n = 0; n < samples; n++) begin
      words.push_back({4'(random.next()), 12'(saturate(sigma * random.gaussian())),
                       4'(random.next()), 12'(saturate(sigma * random.gaussian()))});
    end
  endfunction

endclass
