// One radix-2 decimation-in-frequency stage of the FFT. The first half of every block of
// 2 Delay samples waits in a feedback delay line. The second half meets it in the butterfly:
// sums leave at once and differences go back into the line, to leave on the next block's first
// half, turned by the twiddle W(2 Delay, m). Every sample carries its slot index, which is all
// the control the stage needs. Long lines keep their data in a RAM with a rolling address.

module sw_acq_fft_stage #(
    parameter int unsigned Delay = 64,
    parameter int unsigned InWidth = 15,
    localparam int unsigned OutWidth = InWidth + 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   in_valid_i,
    input  logic        [sw_acq_pkg::BinWidth-1:0] in_index_i,
    input  logic signed [             InWidth-1:0] in_re_i,
    input  logic signed [             InWidth-1:0] in_im_i,
    output logic                                   out_valid_o,
    output logic        [sw_acq_pkg::BinWidth-1:0] out_index_o,
    output logic signed [            OutWidth-1:0] out_re_o,
    output logic signed [            OutWidth-1:0] out_im_o
);

  import sw_acq_pkg::*;

  localparam int unsigned DelayBit = $clog2(Delay);
  localparam bit LineInRam = (Delay >= 32);
  localparam bit HasTwiddle = (Delay > 2);
  localparam bit QuarterTurn = (Delay == 2);
  localparam int unsigned ProductWidth = OutWidth + TwiddleWidth;
  localparam int unsigned DroppedBits = TwiddleFracWidth - 2;
  localparam int unsigned RotatedWidth = ProductWidth - DroppedBits + 1;

  // Feedback delay line
  logic line_valid[Delay];
  logic line_in_valid;
  logic signed [OutWidth-1:0] line_in_re;
  logic signed [OutWidth-1:0] line_in_im;
  logic signed [OutWidth-1:0] line_out_re;
  logic signed [OutWidth-1:0] line_out_im;

  // Butterfly
  logic second_half;
  logic signed [OutWidth-1:0] in_re;
  logic signed [OutWidth-1:0] in_im;
  logic butterfly_valid;
  logic [BinWidth-1:0] butterfly_index;
  logic signed [OutWidth-1:0] butterfly_re;
  logic signed [OutWidth-1:0] butterfly_im;

  assign second_half = in_index_i[DelayBit];
  assign in_re = OutWidth'(in_re_i);
  assign in_im = OutWidth'(in_im_i);

  assign line_in_valid = in_valid_i;
  assign line_in_re = second_half ? line_out_re - in_re : in_re;
  assign line_in_im = second_half ? line_out_im - in_im : in_im;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Delay; slot++) begin
        line_valid[slot] <= 1'b0;
      end
    end else begin
      line_valid[0] <= line_in_valid;
      for (int slot = 1; slot < Delay; slot++) begin
        line_valid[slot] <= line_valid[slot-1];
      end
    end
  end

  if (LineInRam) begin : g_line_ram
    logic [DelayBit-1:0] write_pointer;
    logic [DelayBit-1:0] read_pointer;
    logic [2*OutWidth-1:0] line_rdata;

    // The word read now was written Delay - 1 cycles ago and shows on the next cycle, so the
    // line delays by exactly Delay like the shift register it replaces. Only the valid flags
    // need a reset, and they stay in flops.
    assign read_pointer = write_pointer + 1'b1;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        write_pointer <= '0;
      end else begin
        write_pointer <= read_pointer;
      end
    end

    sw_ram_1r1w #(
        .Depth      (Delay),
        .Width      (2 * OutWidth),
        .AlwaysMacro(1'b1)
    ) u_line (
        .clk_i          (clk_i),
        .read_i         (1'b1),
        .read_address_i (read_pointer),
        .rdata_o        (line_rdata),
        .write_i        (1'b1),
        .write_address_i(write_pointer),
        .wdata_i        ({line_in_re, line_in_im})
    );

    assign line_out_re = line_rdata[2*OutWidth-1:OutWidth];
    assign line_out_im = line_rdata[OutWidth-1:0];
  end else begin : g_line_flops
    logic signed [OutWidth-1:0] line_re[Delay];
    logic signed [OutWidth-1:0] line_im[Delay];

    always_ff @(posedge clk_i) begin
      line_re[0] <= line_in_re;
      line_im[0] <= line_in_im;
      for (int slot = 1; slot < Delay; slot++) begin
        line_re[slot] <= line_re[slot-1];
        line_im[slot] <= line_im[slot-1];
      end
    end

    assign line_out_re = line_re[Delay-1];
    assign line_out_im = line_im[Delay-1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      butterfly_valid <= 1'b0;
    end else begin
      butterfly_valid <= second_half ? in_valid_i : line_valid[Delay-1];
    end
  end

  always_ff @(posedge clk_i) begin
    butterfly_index <= in_index_i;
    if (second_half) begin
      butterfly_re <= line_out_re + in_re;
      butterfly_im <= line_out_im + in_im;
    end else begin
      butterfly_re <= line_out_re;
      butterfly_im <= line_out_im;
    end
  end

  if (HasTwiddle) begin : g_twiddle
    logic [TwiddleAddrWidth-1:0] twiddle_address;
    logic signed [TwiddleWidth-1:0] twiddle_cos;
    logic signed [TwiddleWidth-1:0] twiddle_sin;
    logic signed [ProductWidth-1:0] re_cos;
    logic signed [ProductWidth-1:0] im_sin;
    logic signed [ProductWidth-1:0] im_cos;
    logic signed [ProductWidth-1:0] re_sin;
    logic signed [RotatedWidth-1:0] rotated_re;
    logic signed [RotatedWidth-1:0] rotated_im;
    logic [1:0] valid_pipe;
    logic [BinWidth-1:0] index_pipe[2];

    // Sums leave unturned, differences take W(2 Delay, m) for position m in the block
    always_ff @(posedge clk_i) begin
      if (second_half) begin
        twiddle_address <= '0;
      end else begin
        twiddle_address <= TwiddleAddrWidth'(in_index_i & BinWidth'(Delay - 1))
            << (TwiddleAddrWidth - DelayBit);
      end
    end

    assign twiddle_cos = TwiddleCos[twiddle_address];
    assign twiddle_sin = TwiddleSin[twiddle_address];

    // Multiply by cos - j sin
    sw_multiplier #(
        .AWidth(OutWidth),
        .BWidth(TwiddleWidth)
    ) u_re_cos (
        .clk_i    (clk_i),
        .a_i      (butterfly_re),
        .b_i      (twiddle_cos),
        .product_o(re_cos)
    );

    sw_multiplier #(
        .AWidth(OutWidth),
        .BWidth(TwiddleWidth)
    ) u_im_sin (
        .clk_i    (clk_i),
        .a_i      (butterfly_im),
        .b_i      (twiddle_sin),
        .product_o(im_sin)
    );

    sw_multiplier #(
        .AWidth(OutWidth),
        .BWidth(TwiddleWidth)
    ) u_im_cos (
        .clk_i    (clk_i),
        .a_i      (butterfly_im),
        .b_i      (twiddle_cos),
        .product_o(im_cos)
    );

    sw_multiplier #(
        .AWidth(OutWidth),
        .BWidth(TwiddleWidth)
    ) u_re_sin (
        .clk_i    (clk_i),
        .a_i      (butterfly_re),
        .b_i      (twiddle_sin),
        .product_o(re_sin)
    );

    // Drop the product bits below the last two before adding, to keep the adders short
    assign rotated_re = RotatedWidth'(re_cos >>> DroppedBits) + RotatedWidth'(im_sin >>> DroppedBits)
        + RotatedWidth'(2);
    assign rotated_im = RotatedWidth'(im_cos >>> DroppedBits) - RotatedWidth'(re_sin >>> DroppedBits)
        + RotatedWidth'(2);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_pipe  <= '0;
        out_valid_o <= 1'b0;
      end else begin
        valid_pipe  <= {valid_pipe[0], butterfly_valid};
        out_valid_o <= valid_pipe[1];
      end
    end

    always_ff @(posedge clk_i) begin
      index_pipe[0] <= butterfly_index;
      index_pipe[1] <= index_pipe[0];
      out_index_o   <= index_pipe[1];
      out_re_o      <= OutWidth'(rotated_re >>> 2);
      out_im_o      <= OutWidth'(rotated_im >>> 2);
    end
  end else if (QuarterTurn) begin : g_quarter_turn
    logic turn;
    logic [1:0] valid_pipe;
    logic [BinWidth-1:0] index_pipe[2];
    logic signed [OutWidth-1:0] re_pipe[2];
    logic signed [OutWidth-1:0] im_pipe[2];

    // W(4, 1) = -j, so the turn is a swap and a negation. The rounding of the multiplier path
    // leaves both twiddles of this stage exact, and the latency is kept for the same timing.
    always_ff @(posedge clk_i) begin
      turn <= !second_half && in_index_i[0];
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_pipe  <= '0;
        out_valid_o <= 1'b0;
      end else begin
        valid_pipe  <= {valid_pipe[0], butterfly_valid};
        out_valid_o <= valid_pipe[1];
      end
    end

    always_ff @(posedge clk_i) begin
      index_pipe[0] <= butterfly_index;
      index_pipe[1] <= index_pipe[0];
      out_index_o <= index_pipe[1];
      if (turn) begin
        re_pipe[0] <= butterfly_im;
        im_pipe[0] <= -butterfly_re;
      end else begin
        re_pipe[0] <= butterfly_re;
        im_pipe[0] <= butterfly_im;
      end
      re_pipe[1] <= re_pipe[0];
      im_pipe[1] <= im_pipe[0];
      out_re_o <= re_pipe[1];
      out_im_o <= im_pipe[1];
    end
  end else begin : g_plain
    assign out_valid_o = butterfly_valid;
    assign out_index_o = butterfly_index;
    assign out_re_o = butterfly_re;
    assign out_im_o = butterfly_im;
  end

endmodule
