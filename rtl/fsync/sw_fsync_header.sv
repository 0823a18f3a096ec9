// Header check and payload length. The CRC-8 and the field ranges decide whether the
// decoded header is accepted, and the payload length in symbols is ceil(C / 2) with
// C = N + ceil(N / P) coded bits for N encoder input bits and puncture period P. The
// division by P is a multiply by a rounded reciprocal, exact over every valid N. Results
// appear six cycles after the bits.

module sw_fsync_header
  import sw_pkg::HeaderInfoBits, sw_pkg::HeaderBits, sw_pkg::CrcWidth, sw_pkg::CrcInit;
  import sw_pkg::CrcPoly;
  import sw_pkg::TailBits, sw_pkg::RsTMax, sw_pkg::RsT16, sw_pkg::header_t;
  import sw_pkg::Rate2_3, sw_pkg::Rate3_4, sw_pkg::Rate5_6, sw_pkg::Rate7_8;
#(
    parameter int unsigned MaxDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input logic [HeaderInfoBits-1:0] bits_i,

    output logic           header_ok_o,
    output header_t        header_o,
    output logic    [15:0] symbols_o
);

  localparam int unsigned Steps = 5;
  localparam int unsigned LengthWidth = 9;
  localparam int unsigned ProductWidth = 12;
  localparam int unsigned InputBitsWidth = 15;
  localparam int unsigned ReciprocalWidth = 20;
  localparam int unsigned ReciprocalShift = 18;

  logic [Steps-1:0] step;

  logic crc_ok;
  logic range_ok;
  header_t header;
  logic [LengthWidth-1:0] codeword_length;
  logic [3:0] depth;
  logic [ProductWidth-1:0] partial[4];
  logic [InputBitsWidth-1:0] input_bits;
  logic [InputBitsWidth-1:0] rounded_bits;
  logic [ReciprocalWidth-1:0] reciprocal;
  logic [InputBitsWidth-1:0] quotient;
  logic [CrcWidth-1:0] crc;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step <= '0;
    end else begin
      step <= {step[Steps-2:0], start_i};
    end
  end

  // CRC-8 over the 32 header bits, most significant first. Each CRC bit is the parity of a
  // fixed set of header bits and of the initial value, so the check is one XOR tree per bit.
  function automatic logic [CrcWidth-1:0][HeaderBits-1:0] crc_masks();
    logic [CrcWidth-1:0][HeaderBits-1:0] masks;
    for (int data_bit = 0; data_bit < HeaderBits; data_bit++) begin
      logic [CrcWidth-1:0] register;
      register = '0;
      for (int index = HeaderBits - 1; index >= 0; index--) begin
        logic feedback;
        feedback = register[CrcWidth-1] ^ (index == data_bit);
        register = {register[CrcWidth-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
      end
      for (int crc_bit = 0; crc_bit < CrcWidth; crc_bit++) begin
        masks[crc_bit][data_bit] = register[crc_bit];
      end
    end
    return masks;
  endfunction

  function automatic logic [CrcWidth-1:0] crc_of_init();
    logic [CrcWidth-1:0] register;
    register = CrcInit;
    for (int index = 0; index < HeaderBits; index++) begin
      register = {register[CrcWidth-2:0], 1'b0} ^ (register[CrcWidth-1] ? CrcPoly : '0);
    end
    return register;
  endfunction

  localparam logic [CrcWidth-1:0][HeaderBits-1:0] CrcMasks = crc_masks();
  localparam logic [CrcWidth-1:0] CrcOfInit = crc_of_init();

  always_comb begin
    for (int crc_bit = 0; crc_bit < CrcWidth; crc_bit++) begin
      crc[crc_bit] = CrcOfInit[crc_bit] ^ (^(bits_i[HeaderInfoBits-1:CrcWidth] & CrcMasks[crc_bit]));
    end
  end

  // Fields
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      header_t decoded;
      decoded = header_t'(bits_i[HeaderInfoBits-1:CrcWidth]);
      header <= decoded;
      crc_ok <= (crc == bits_i[CrcWidth-1:0]);
      range_ok <= (decoded.rate <= Rate7_8) && (decoded.kprime != '0) &&
          (decoded.kprime <= ((decoded.rs_code == RsT16) ? 8'd223 : 8'd239)) &&
          ({1'b0, decoded.depth_m1} < 4'(MaxDepth));
      codeword_length <= LengthWidth'(decoded.kprime) +
          ((decoded.rs_code == RsT16) ? LengthWidth'(2 * RsTMax) : LengthWidth'(RsTMax));
      depth <= 4'(decoded.depth_m1) + 1'b1;
    end
  end

  // I (k' + 2t) as shifted partial products
  always_ff @(posedge clk_i) begin
    if (step[0]) begin
      for (int bit_index = 0; bit_index < 4; bit_index++) begin
        partial[bit_index] <= depth[bit_index] ? ProductWidth'(codeword_length) << bit_index : '0;
      end
    end
  end

  // N = 8 I (k' + 2t) + 6, rounded up to a multiple of P before the reciprocal
  always_ff @(posedge clk_i) begin
    if (step[1]) begin
      logic [InputBitsWidth-1:0] total;
      total = (InputBitsWidth'(partial[0]) + InputBitsWidth'(partial[1]) +
               InputBitsWidth'(partial[2]) + InputBitsWidth'(partial[3])) << 3;
      total = total + InputBitsWidth'(TailBits);
      input_bits <= total;
      unique case (header.rate)
        Rate2_3: begin
          rounded_bits <= total + 1'b1;
          reciprocal   <= ReciprocalWidth'(131072);
        end
        Rate3_4: begin
          rounded_bits <= total + InputBitsWidth'(2);
          reciprocal   <= ReciprocalWidth'(87382);
        end
        Rate5_6: begin
          rounded_bits <= total + InputBitsWidth'(4);
          reciprocal   <= ReciprocalWidth'(52429);
        end
        Rate7_8: begin
          rounded_bits <= total + InputBitsWidth'(6);
          reciprocal   <= ReciprocalWidth'(37450);
        end
        default: begin
          rounded_bits <= total;
          reciprocal   <= ReciprocalWidth'(262144);
        end
      endcase
    end
  end

  sw_multiplier #(
      .AWidth     (InputBitsWidth + 1),
      .BWidth     (ReciprocalWidth),
      .SplitWidth (ReciprocalWidth / 2),
      .ResultLsb  (ReciprocalShift),
      .ResultWidth(InputBitsWidth)
  ) u_reciprocal (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, rounded_bits})),
      .b_i      ($signed(reciprocal)),
      .product_o(quotient)
  );

  // Symbols = ceil((N + ceil(N / P)) / 2)
  always_ff @(posedge clk_i) begin
    if (step[4]) begin
      logic [InputBitsWidth:0] coded;
      coded = (InputBitsWidth + 1)'(input_bits) + (InputBitsWidth + 1)'(quotient) + 1'b1;
      symbols_o <= 16'(coded >> 1);
      header_o <= header;
      header_ok_o <= crc_ok && range_ok;
    end
  end

endmodule
