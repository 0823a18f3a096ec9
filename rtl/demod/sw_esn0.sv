// Es/N0 from the decision-directed moments, in 0.25 dB steps. With a1 the mean of |I| + |Q| and
// a2 the mean of I^2 + Q^2, the plain moments give Es/N0 = a1^2 / (2 a2 - a1^2), and the
// equalized ones (a1^2 + 2 i2) / (2 a2 - a1^2) with i2 the mean of the squared ISI taken off.
// The ratio goes to log2 through a leading-one detector and a 32-entry mantissa table, and the
// difference is scaled by 4 x 10 log10(2) as 193/1024. The moments are taken from the issue
// itself and held, and the stages after them run freely. The matched filter's loss at the
// loop frequency, less what the equalizer takes back, is added to the log2 ratio.

module sw_esn0
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                load_i,
    input  logic        [ MomentCountWidth-1:0] count_i,
    input  logic        [   MomentAbsWidth-1:0] abs_i,
    input  logic        [MomentSquareWidth-1:0] square_i,
    input  logic        [   MomentAbsWidth-1:0] equalized_abs_i,
    input  logic        [MomentSquareWidth-1:0] equalized_square_i,
    input  logic        [MomentSquareWidth-1:0] isi_i,
    input  logic signed [        FreqWidth-1:0] coarse_freq_i,
    input  logic signed [        FreqWidth-1:0] freq_i,
    output logic signed [        EsN0Width-1:0] esn0_o,
    output logic        [ OffsetIndexWidth-1:0] offset_index_o,
    output logic                                offset_negative_o
);

  localparam int unsigned MeanWidth = RailSumWidth + 4;
  localparam int unsigned PowerWidth = 2 * MeanWidth;
  localparam int unsigned NoiseWidth = PowerWidth + 2;
  localparam int unsigned TableIndexWidth = 5;
  localparam int unsigned LogWidth = 14;
  localparam int unsigned OffsetEntries = 2 ** OffsetIndexWidth;
  localparam int unsigned LossWidth = 4;
  localparam int unsigned TotalFreqWidth = FreqWidth + 1;
  // |f| in 1/128 cycle per symbol is the total frequency's bits from here up
  localparam int unsigned OffsetLsb = FreqWidth - 7;

  // Written by gen_esn0_tables.py
  localparam logic [LossWidth-1:0] LossTable[OffsetEntries] = '{
      LossWidth'(0),
      LossWidth'(0),
      LossWidth'(0),
      LossWidth'(0),
      LossWidth'(0),
      LossWidth'(1),
      LossWidth'(1),
      LossWidth'(1),
      LossWidth'(1),
      LossWidth'(2),
      LossWidth'(2),
      LossWidth'(2),
      LossWidth'(2),
      LossWidth'(3),
      LossWidth'(3),
      LossWidth'(4),
      LossWidth'(4),
      LossWidth'(5),
      LossWidth'(5),
      LossWidth'(6),
      LossWidth'(6),
      LossWidth'(7),
      LossWidth'(7),
      LossWidth'(8),
      LossWidth'(8),
      LossWidth'(9),
      LossWidth'(10),
      LossWidth'(10),
      LossWidth'(11),
      LossWidth'(12),
      LossWidth'(13),
      LossWidth'(14)
  };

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

  logic [MeanWidth-1:0] mean[2];
  logic [MeanWidth-1:0] mean_held[2];
  logic [MomentSquareWidth-1:0] square_held[2];
  logic [MomentSquareWidth-1:0] isi_held;
  logic count_empty;
  logic plain_only;
  logic signed [PowerWidth:0] signal_product[2];
  logic [MomentSquareWidth-1:0] square[2][2];
  logic [MomentSquareWidth-1:0] isi[2];
  logic [5:0] empty;
  logic [4:0] plain;
  logic [PowerWidth-1:0] signal_power[2][2];
  logic signed [NoiseWidth-1:0] noise_power[2];
  logic [NoiseWidth-1:0] noise_held[2];
  logic [5:0] signal_msb[2][2];
  logic [5:0] noise_msb[2][2];
  logic [1:0] clean[3];
  logic [TableIndexWidth-1:0] signal_index[2];
  logic [TableIndexWidth-1:0] noise_index[2];
  logic signed [LogWidth-1:0] ratio_log[2];
  logic signed [FreqWidth-1:0] coarse_freq_held;
  logic signed [FreqWidth-1:0] freq_held;
  logic signed [TotalFreqWidth-1:0] total_freq;
  logic [TotalFreqWidth-1:0] offset_magnitude;

  // a1 of both sets with four fraction bits, squared over two stages. The moments are registered
  // here on the issue, a cycle before the demodulator's own context register has them, so the
  // squares start from a flop and the result still comes seven cycles after that register.
  assign mean[0] = MeanWidth'(abs_i >> (MomentAbsWidth - MeanWidth));
  assign mean[1] = MeanWidth'(equalized_abs_i >> (MomentAbsWidth - MeanWidth));

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      mean_held <= mean;
      square_held[0] <= square_i;
      square_held[1] <= equalized_square_i;
      isi_held <= isi_i;
      count_empty <= count_i == '0;
      plain_only <= count_i <= MomentCountWidth'(EqualizerDelay);
      coarse_freq_held <= coarse_freq_i;
      freq_held <= freq_i;
    end
  end

  // Offset index, ready long before the ratios need it
  always_ff @(posedge clk_i) begin
    total_freq <= TotalFreqWidth'(coarse_freq_held) + TotalFreqWidth'(freq_held);
  end

  always_ff @(posedge clk_i) begin
    offset_magnitude <= total_freq[TotalFreqWidth-1] ? TotalFreqWidth'(-total_freq) :
        TotalFreqWidth'(total_freq);
    offset_negative_o <= total_freq[TotalFreqWidth-1];
  end

  always_ff @(posedge clk_i) begin
    if ((offset_magnitude >> OffsetLsb) >= TotalFreqWidth'(OffsetEntries)) begin
      offset_index_o <= OffsetIndexWidth'(OffsetEntries - 1);
    end else begin
      offset_index_o <= OffsetIndexWidth'(offset_magnitude >> OffsetLsb);
    end
  end

  for (genvar set = 0; set < 2; set++) begin : g_square
    sw_multiplier #(
        .AWidth (MeanWidth + 1),
        .BWidth (MeanWidth),
        .BSigned(1'b0)
    ) u_square (
        .clk_i    (clk_i),
        .a_i      ($signed({1'b0, mean_held[set]})),
        .b_i      (mean_held[set]),
        .product_o(signal_product[set])
    );
  end

  always_ff @(posedge clk_i) begin
    square[0] <= square_held;
    square[1] <= square[0];
    isi[0] <= isi_held;
    isi[1] <= isi[0];
    empty <= {empty[4:0], count_empty};
    plain <= {plain[3:0], plain_only};
  end

  // Signal and noise of both sets, all with eight fraction bits: a1^2 and 2 a2 - a1^2 for the
  // plain moments, a1^2 + 2 i2 and 2 a2 - a1^2 for the equalized ones. The ISI that the
  // equalizer took off is signal that the offset moved out of the decision sample.
  always_ff @(posedge clk_i) begin
    signal_power[0][0] <= PowerWidth'(signal_product[0]);
    signal_power[0][1] <= PowerWidth'(signal_product[1]) + PowerWidth'({isi[1], 4'b0});
    for (int set = 0; set < 2; set++) begin
      noise_power[set] <= $signed(NoiseWidth'({1'b0, square[1][set], 4'b0})) -
          $signed(NoiseWidth'(signal_product[set]));
    end
  end

  // Leading ones of both sets
  always_ff @(posedge clk_i) begin
    for (int set = 0; set < 2; set++) begin
      signal_power[1][set] <= signal_power[0][set];
      noise_held[set] <= noise_power[set];
      signal_msb[0][set] <= leading_one(48'(signal_power[0][set]));
      noise_msb[0][set] <= leading_one(48'(noise_power[set]));
      clean[0][set] <= noise_power[set][NoiseWidth-1] || (noise_power[set] == '0);
    end
  end

  // Mantissas
  always_ff @(posedge clk_i) begin
    logic [47:0] signal_normalized;
    logic [47:0] noise_normalized;
    for (int set = 0; set < 2; set++) begin
      signal_normalized = 48'(signal_power[1][set]) << (6'd47 - signal_msb[0][set]);
      noise_normalized  = 48'(noise_held[set]) << (6'd47 - noise_msb[0][set]);
      signal_index[set] <= TableIndexWidth'(signal_normalized >> (47 - TableIndexWidth));
      noise_index[set] <= TableIndexWidth'(noise_normalized >> (47 - TableIndexWidth));
      signal_msb[1][set] <= signal_msb[0][set];
      noise_msb[1][set] <= noise_msb[0][set];
      clean[1][set] <= clean[0][set];
    end
  end

  // log2 ratios in 1/64 with the filter loss
  always_ff @(posedge clk_i) begin
    for (int set = 0; set < 2; set++) begin
      ratio_log[set] <= ((LogWidth'(signal_msb[1][set]) - LogWidth'(noise_msb[1][set])) <<< 6) +
          LogWidth'(LogMantissa[signal_index[set]]) - LogWidth'(LogMantissa[noise_index[set]]) +
          LogWidth'(LossTable[offset_index_o]);
      clean[2][set] <= clean[1][set];
    end
  end

  // Quarter dB from the larger ratio. Each set can only read low from its own flaw, the plain one
  // from the ISI it keeps and the equalized one from its taps' noise, so the larger is taken.
  // The equalized set has no samples over the first four symbols.
  always_ff @(posedge clk_i) begin
    logic signed [LogWidth-1:0] chosen;
    logic signed [LogWidth+8:0] scaled;
    logic ceiling;
    chosen = (!plain[4] && (ratio_log[1] > ratio_log[0])) ? ratio_log[1] : ratio_log[0];
    ceiling = clean[2][0] || (!plain[4] && clean[2][1]);
    scaled = ((LogWidth + 9)'(chosen) <<< 7) + ((LogWidth + 9)'(chosen) <<< 6) +
        (LogWidth + 9)'(chosen) + (LogWidth + 9)'(512);
    if (empty[5]) begin
      esn0_o <= '0;
    end else if (ceiling) begin
      esn0_o <= EsN0Width'(EsN0Ceiling);
    end else begin
      esn0_o <= EsN0Width'(scaled >>> 10);
    end
  end

endmodule
