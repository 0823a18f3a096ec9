// Es/N0 from the decision-directed moments, in 0.25 dB steps. With a1 the mean of
// |I| + |Q| and a2 the mean of I^2 + Q^2, Es/N0 = a1^2 / (2 a2 - a1^2). Both terms go to
// log2 through a leading-one detector and a 32-entry mantissa table, and the difference is
// scaled by 4 x 10 log10(2) as 193/1024. The predicted ISI power comes off a2 first. The
// moments are taken from the issue itself and held, and the stages after them run freely.

module sw_esn0
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                load_i,
    input  logic        [ MomentCountWidth-1:0] count_i,
    input  logic        [   MomentAbsWidth-1:0] abs_i,
    input  logic        [MomentSquareWidth-1:0] square_i,
    input  logic        [MomentSquareWidth-1:0] isi_i,
    output logic signed [        EsN0Width-1:0] esn0_o
);

  localparam int unsigned MeanWidth = RailSumWidth + 4;
  localparam int unsigned PowerWidth = 2 * MeanWidth;
  localparam int unsigned NoiseWidth = PowerWidth + 2;
  localparam int unsigned TableIndexWidth = 5;
  localparam int unsigned LogWidth = 14;

  // 64 log2(1 + (k + 0.5) / 32)
  localparam logic [5:0] LogMantissa[2**TableIndexWidth] = '{
      6'd1,
      6'd4,
      6'd7,
      6'd10,
      6'd12,
      6'd15,
      6'd17,
      6'd19,
      6'd22,
      6'd24,
      6'd26,
      6'd28,
      6'd30,
      6'd32,
      6'd35,
      6'd36,
      6'd38,
      6'd40,
      6'd42,
      6'd44,
      6'd46,
      6'd47,
      6'd49,
      6'd51,
      6'd52,
      6'd54,
      6'd56,
      6'd57,
      6'd59,
      6'd60,
      6'd62,
      6'd63
  };

  logic [MeanWidth-1:0] mean;
  logic [MeanWidth-1:0] mean_held;
  logic [MomentSquareWidth-1:0] square_held;
  logic [MomentSquareWidth-1:0] isi_held;
  logic count_empty;
  logic signed [PowerWidth:0] signal_product;
  logic [MomentSquareWidth-1:0] square[2];
  logic [5:0] empty;
  logic [PowerWidth-1:0] signal_power[2];
  logic signed [NoiseWidth-1:0] noise_power;
  logic [NoiseWidth-1:0] noise_held;
  logic [5:0] signal_msb[2];
  logic [5:0] noise_msb[2];
  logic [2:0] clean;
  logic [TableIndexWidth-1:0] signal_index;
  logic [TableIndexWidth-1:0] noise_index;
  logic signed [LogWidth-1:0] ratio_log;

  // a1 with four fraction bits, squared over two stages. The moments are registered here on
  // the issue, a cycle before the demodulator's own context register has them, so the square
  // starts from a flop and the result still comes seven cycles after that register.
  assign mean = MeanWidth'(abs_i >> (MomentAbsWidth - MeanWidth));

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      mean_held <= mean;
      square_held <= square_i;
      isi_held <= isi_i;
      count_empty <= count_i == '0;
    end
  end

  sw_multiplier #(
      .AWidth(MeanWidth + 1),
      .BWidth(MeanWidth),
      .BSigned(1'b0)
  ) u_square (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, mean_held})),
      .b_i      (mean_held),
      .product_o(signal_product)
  );

  always_ff @(posedge clk_i) begin
    square[0] <= (square_held > isi_held) ? square_held - isi_held : '0;
    square[1] <= square[0];
    empty <= {empty[4:0], count_empty};
  end

  // Noise moment 2 a2 - a1^2, both with eight fraction bits
  always_ff @(posedge clk_i) begin
    signal_power[0] <= PowerWidth'(signal_product);
    noise_power <= $signed(
        NoiseWidth'({1'b0, square[1], 4'b0})
    ) - $signed(
        NoiseWidth'(signal_product)
    );
  end

  // Leading ones
  always_ff @(posedge clk_i) begin
    signal_power[1] <= signal_power[0];
    noise_held <= noise_power;
    signal_msb[0] <= leading_one(48'(signal_power[0]));
    noise_msb[0] <= leading_one(48'(noise_power));
    clean[0] <= noise_power[NoiseWidth-1] || (noise_power == '0);
  end

  // Mantissas
  always_ff @(posedge clk_i) begin
    logic [47:0] signal_normalized;
    logic [47:0] noise_normalized;
    signal_normalized = 48'(signal_power[1]) << (6'd47 - signal_msb[0]);
    noise_normalized  = 48'(noise_held) << (6'd47 - noise_msb[0]);
    signal_index <= TableIndexWidth'(signal_normalized >> (47 - TableIndexWidth));
    noise_index <= TableIndexWidth'(noise_normalized >> (47 - TableIndexWidth));
    signal_msb[1] <= signal_msb[0];
    noise_msb[1] <= noise_msb[0];
    clean[1] <= clean[0];
  end

  // log2 ratio in 1/64
  always_ff @(posedge clk_i) begin
    ratio_log <= ((LogWidth'(signal_msb[1]) - LogWidth'(noise_msb[1])) <<< 6) +
        LogWidth'(LogMantissa[signal_index]) - LogWidth'(LogMantissa[noise_index]);
    clean[2] <= clean[1];
  end

  // Quarter dB
  always_ff @(posedge clk_i) begin
    logic signed [LogWidth+8:0] scaled;
    scaled = ((LogWidth + 9)'(ratio_log) <<< 7) + ((LogWidth + 9)'(ratio_log) <<< 6) +
        (LogWidth + 9)'(ratio_log) + (LogWidth + 9)'(512);
    if (empty[5]) begin
      esn0_o <= '0;
    end else if (clean[2]) begin
      esn0_o <= EsN0Width'(EsN0Ceiling);
    end else begin
      esn0_o <= EsN0Width'(scaled >>> 10);
    end
  end

endmodule
