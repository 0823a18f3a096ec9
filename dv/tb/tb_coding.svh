// Channel codes of the burst format

typedef int unsigned byte_queue_t[$];
typedef bit bit_queue_t[$];

class tb_gf;

  static int unsigned exp_table[512];
  static int unsigned log_table[256];
  static bit built;

  static function void build();
    int unsigned x = 1;
    if (built) return;
    for (int i = 0; i < 255; i++) begin
      exp_table[i] = x;
      log_table[x] = i;
      x = x << 1;
      if (x[8]) x = x ^ 'h11D;
    end
    for (int i = 255; i < 512; i++) exp_table[i] = exp_table[i-255];
    log_table[0] = 0;
    built = 1;
  endfunction

  static function int unsigned mul(int unsigned a, int unsigned b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  static function int unsigned inv(int unsigned a);
    return exp_table[255-log_table[a]];
  endfunction

  static function int unsigned alpha(int power);
    power = power % 255;
    if (power < 0) power += 255;
    return exp_table[power];
  endfunction

endclass

// Polynomials are held lowest degree first. A codeword is held as sent, so byte p of a
// codeword of length n is the coefficient of x^(n-1-p).
class tb_rs;

  static function void generator(int t, output int unsigned poly[]);
    int unsigned next[];
    tb_gf::build();
    poly = new[1];
    poly[0] = 1;
    for (int i = 0; i < 2 * t; i++) begin
      next = new[poly.size()+1];
      foreach (next[j]) next[j] = 0;
      foreach (poly[j]) begin
        next[j+1] ^= poly[j];
        next[j] ^= tb_gf::mul(poly[j], tb_gf::alpha(i));
      end
      poly = next;
    end
  endfunction

  static function void encode(int t, const ref int unsigned data[], output int unsigned codeword[]);
    int unsigned poly[];
    int unsigned remainder[];
    int unsigned feedback;
    int parity = 2 * t;
    generator(t, poly);
    remainder = new[parity];
    foreach (remainder[j]) remainder[j] = 0;
    foreach (data[p]) begin
      feedback = data[p] ^ remainder[parity-1];
      for (int j = parity - 1; j > 0; j--) remainder[j] = remainder[j-1] ^ tb_gf::mul(feedback, poly[j]);
      remainder[0] = tb_gf::mul(feedback, poly[0]);
    end
    codeword = new[data.size()+parity];
    foreach (data[p]) codeword[p] = data[p];
    for (int j = 0; j < parity; j++) codeword[data.size()+j] = remainder[parity-1-j];
  endfunction

  static function int unsigned eval_at(const ref int unsigned codeword[], input int unsigned x);
    int unsigned sum = 0;
    foreach (codeword[p]) sum = tb_gf::mul(sum, x) ^ codeword[p];
    return sum;
  endfunction

  // Bounded-distance decoding with the acceptance rule of the specification. Returns the
  // number of corrected bytes, or -1 when the codeword is not decodable within t.
  static function int decode(int t, const ref int unsigned received[], output int unsigned corrected[]);
    int unsigned syndrome[];
    int unsigned locator[];
    int unsigned previous[];
    int unsigned saved[];
    int unsigned evaluator[];
    int unsigned discrepancy;
    int unsigned last_discrepancy;
    int unsigned scale;
    int unsigned x_inv;
    int unsigned numerator;
    int unsigned denominator;
    int unsigned value;
    int length = 0;
    int shift = 1;
    int degree;
    int roots = 0;
    int n = received.size();
    bit all_zero = 1;

    tb_gf::build();
    corrected = received;

    // Syndromes
    syndrome = new[2*t];
    foreach (syndrome[i]) begin
      syndrome[i] = eval_at(received, tb_gf::alpha(i));
      if (syndrome[i] != 0) all_zero = 0;
    end
    if (all_zero) return 0;

    // Berlekamp-Massey
    locator = new[2*t+1];
    previous = new[2*t+1];
    foreach (locator[i]) begin
      locator[i] = 0;
      previous[i] = 0;
    end
    locator[0] = 1;
    previous[0] = 1;
    last_discrepancy = 1;
    for (int r = 0; r < 2 * t; r++) begin
      discrepancy = syndrome[r];
      for (int i = 1; i <= length; i++) discrepancy ^= tb_gf::mul(locator[i], syndrome[r-i]);
      if (discrepancy == 0) begin
        shift++;
      end else begin
        scale = tb_gf::mul(discrepancy, tb_gf::inv(last_discrepancy));
        saved = locator;
        for (int i = 0; i + shift <= 2 * t; i++) locator[i+shift] ^= tb_gf::mul(scale, previous[i]);
        if (2 * length <= r) begin
          length = r + 1 - length;
          previous = saved;
          last_discrepancy = discrepancy;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    degree = 0;
    foreach (locator[i]) if (locator[i] != 0) degree = i;
    if (degree > t || degree != length) return -1;

    // Evaluator
    evaluator = new[2*t];
    foreach (evaluator[i]) begin
      evaluator[i] = 0;
      for (int j = 0; j <= i; j++) evaluator[i] ^= tb_gf::mul(syndrome[j], locator[i-j]);
    end

    // Chien and Forney over every power, roots outside the shortened word fail
    for (int power = 0; power < 255; power++) begin
      x_inv = tb_gf::alpha(-power);
      value = 0;
      for (int i = degree; i >= 0; i--) value = tb_gf::mul(value, x_inv) ^ locator[i];
      if (value != 0) continue;
      if (power >= n) begin
        corrected = received;
        return -1;
      end
      roots++;
      numerator = 0;
      for (int i = 2 * t - 1; i >= 0; i--) numerator = tb_gf::mul(numerator, x_inv) ^ evaluator[i];
      denominator = 0;
      for (int i = degree; i >= 1; i--) begin
        if (i % 2 == 1) denominator ^= tb_gf::mul(locator[i], tb_gf::alpha(-power * (i - 1)));
      end
      if (denominator == 0) begin
        corrected = received;
        return -1;
      end
      value = tb_gf::mul(tb_gf::alpha(power), tb_gf::mul(numerator, tb_gf::inv(denominator)));
      corrected[n-1-power] ^= value;
    end
    if (roots != degree) begin
      corrected = received;
      return -1;
    end
    return degree;
  endfunction

endclass

class tb_conv;

  static function int period(int rate);
    case (rate)
      0: return 1;
      1: return 2;
      2: return 3;
      3: return 5;
      default: return 7;
    endcase
  endfunction

  static function bit keep_x(int rate, int column);
    string pattern;
    case (rate)
      0: pattern = "1";
      1: pattern = "10";
      2: pattern = "101";
      3: pattern = "10101";
      default: pattern = "1000101";
    endcase
    return pattern[column] == "1";
  endfunction

  static function bit keep_y(int rate, int column);
    string pattern;
    case (rate)
      0: pattern = "1";
      1: pattern = "11";
      2: pattern = "110";
      3: pattern = "11010";
      default: pattern = "1111010";
    endcase
    return pattern[column] == "1";
  endfunction

  // Encode from the zero state. The input must already carry its tail bits.
  static function void encode(const ref bit_queue_t bits, input int rate, ref bit_queue_t coded);
    bit [6:0] state = '0;
    int column = 0;
    int p = period(rate);
    foreach (bits[n]) begin
      state = {bits[n], state[6:1]};
      if (keep_x(rate, column)) coded.push_back(^(state & 7'o171));
      if (keep_y(rate, column)) coded.push_back(^(state & 7'o133));
      column = (column + 1 == p) ? 0 : column + 1;
    end
  endfunction

  static function int coded_length(int input_bits, int rate);
    int p = period(rate);
    int kept = 0;
    for (int column = 0; column < p; column++) kept += keep_x(rate, column) + keep_y(rate, column);
    coded_length = kept * (input_bits / p);
    for (int column = 0; column < input_bits % p; column++) begin
      coded_length += keep_x(rate, column) + keep_y(rate, column);
    end
  endfunction

endclass

function automatic bit [7:0] tb_crc8(bit [31:0] word);
  bit [7:0] crc = 8'hFF;
  bit feedback;
  for (int i = 31; i >= 0; i--) begin
    feedback = crc[7] ^ word[i];
    crc = crc << 1;
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction
