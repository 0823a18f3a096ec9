// GF(256) arithmetic and sizes of the Reed-Solomon decoder

package sw_rs_pkg;
  import sw_pkg::*;

  localparam int unsigned GfWidth = 8;
  localparam int unsigned ProductWidth = 2 * GfWidth - 1;
  localparam int unsigned GfOrder = 255;

  typedef logic [GfWidth-1:0] gf_t;
  typedef logic [ProductWidth-1:0] gf_product_t;
  typedef logic [GfWidth-1:0][GfWidth-1:0] gf_matrix_t;

  // Decoder geometry at t = 16
  localparam int unsigned NumSyndromes = 2 * RsTMax;
  localparam int unsigned LocatorTerms = RsTMax + 1;
  localparam int unsigned EvaluatorTerms = RsTMax;
  localparam int unsigned BmCells = 3 * RsTMax + 1;
  localparam int unsigned IterationWidth = $clog2(NumSyndromes + 1);
  localparam int unsigned LengthWidth = $clog2(RsTMax + 1);
  localparam int unsigned ChienLanes = 8;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordWidth = 8 * WordBytes;
  localparam int unsigned WordIndexWidth = $clog2(SlotWordsPerCodeword);
  localparam int unsigned MaxFixWords = RsTMax;
  localparam int unsigned FixIndexWidth = $clog2(MaxFixWords + 1);
  localparam int unsigned FixAddressWidth = 1 + $clog2(MaxFixWords);
  localparam int unsigned FixWidth = WordIndexWidth + 8 * 8;
  localparam int unsigned SyndromeBits = NumSyndromes * GfWidth;

  // Carry-less product, the first half of a multiply
  function automatic gf_product_t gf_clmul(gf_t a, gf_t b);
    gf_product_t product;
    product = '0;
    for (int k = 0; k < GfWidth; k++) begin
      if (b[k]) begin
        product = product ^ (gf_product_t'(a) << k);
      end
    end
    return product;
  endfunction

  // Reduction modulo p(x), the second half
  function automatic gf_t gf_reduce(gf_product_t product);
    gf_product_t remainder;
    remainder = product;
    for (int k = ProductWidth - 1; k >= GfWidth; k--) begin
      if (remainder[k]) begin
        remainder = remainder ^ (gf_product_t'(GfPoly) << (k - GfWidth));
      end
    end
    return remainder[GfWidth-1:0];
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    return gf_reduce(gf_clmul(a, b));
  endfunction

  // alpha^exponent for any integer exponent, elaboration only
  function automatic gf_t gf_alpha_pow(int exponent);
    int  reduced;
    gf_t value;
    gf_t square;
    reduced = exponent % int'(GfOrder);
    if (reduced < 0) begin
      reduced = reduced + int'(GfOrder);
    end
    value  = 8'h01;
    square = 8'h02;
    for (int k = 0; k < GfWidth; k++) begin
      if (reduced[k]) begin
        value = gf_mul(value, square);
      end
      square = gf_mul(square, square);
    end
    return value;
  endfunction

  // Multiplication by a constant as an 8x8 bit matrix, row r gives output bit r
  function automatic gf_matrix_t gf_matrix(gf_t constant);
    gf_matrix_t matrix;
    gf_t column;
    for (int k = 0; k < GfWidth; k++) begin
      column = gf_mul(constant, gf_t'(1 << k));
      for (int r = 0; r < GfWidth; r++) begin
        matrix[r][k] = column[r];
      end
    end
    return matrix;
  endfunction

  function automatic gf_t gf_apply(gf_t value, gf_matrix_t matrix);
    gf_t result;
    for (int r = 0; r < GfWidth; r++) begin
      result[r] = ^(value & matrix[r]);
    end
    return result;
  endfunction

  // Inverse table, entry 0 is 0
  function automatic logic [255:0][GfWidth-1:0] gf_inverse_table();
    logic [255:0][GfWidth-1:0] table_value;
    gf_t power;
    gf_t inverse;
    table_value = '0;
    power = 8'h01;
    inverse = 8'h01;
    for (int e = 0; e < int'(GfOrder); e++) begin
      table_value[power] = inverse;
      power = gf_mul(power, 8'h02);
      inverse = gf_mul(inverse, gf_alpha_pow(-1));
    end
    return table_value;
  endfunction

  // Codeword identity carried through the decoding pipeline
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [DepthWidth-1:0] codeword;
    logic last;
    logic t8;
    logic [7:0] kprime;
    logic slot;
  } codeword_tag_t;

  // Burst waiting to be decoded
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [DepthWidth-1:0] depth_m1;
    logic t8;
    logic [7:0] kprime;
    logic slot;
  } decode_job_t;

  // Report order entry, a burst or a marker
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic marker;
    status_e status;
    logic slot;
  } order_entry_t;

  // Finished burst from the write-back
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic slot;
    logic failed;
    logic [MaxDepth-1:0][7:0] corrected;
  } burst_result_t;

endpackage
