// Es/N0 from the decision-directed moments, in 0.25 dB steps. With a1 the mean of |I| + |Q| and
// a2 the mean of I^2 + Q^2, the plain moments give Es/N0 = a1^2 / (2 a2 - a1^2), and the
// equalized ones (a1^2 + 2 i2) / (2 a2 - a1^2) with i2 the mean of the squared ISI taken off.
// The ratio goes to log2 through a leading-one detector and a 32-entry mantissa table, and the
// difference is scaled by 4 x 10 log10(2) as 193/1024. The moments are taken from the issue
// itself and held, and the stages after them run freely. The matched filter's loss at the
// loop frequency, less what the equalizer takes back, is added to the log2 ratio. The preamble
// moments give a third ratio, (S_I^2 + S_Q^2) / (n S_2 - S_I^2 - S_Q^2) for the sums S over n
// symbols, which is pooled with the larger data ratio in the log domain, weighted by the counts.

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
    input  logic        [PreambleCountWidth-1:0] preamble_count_i,
    input  logic signed [  PreambleSumWidth-1:0] preamble_sum_i_i,
    input  logic signed [  PreambleSumWidth-1:0] preamble_sum_q_i,
    input  logic     [PreambleSquareWidth-1:0] preamble_square_i,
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

  localparam int unsigned PreambleProductWidth = 2 * PreambleSumWidth;
  localparam int unsigned PreamblePowerWidth = PreambleProductWidth + 1;
  localparam int unsigned ScaledSquareWidth = PreambleCountWidth + 1 + PreambleSquareWidth;
  localparam int unsigned WeightWidth = 6;
  localparam int unsigned WeightFraction = 5;
  localparam int unsigned CountLogWidth = 7;
  localparam int unsigned WeightIndexWidth = 5;
  localparam int WeightIndexLimit = 2 ** (WeightIndexWidth - 1);
  localparam int unsigned PooledWidth = LogWidth + WeightWidth + 1;

  // Preamble weight in 1/32, 32 / (1 + 2^(-t/4)) rounded, for t = -16 to 15 the difference of
  // the counts' logs in quarters
  localparam logic [WeightWidth-1:0] WeightTable[2**WeightIndexWidth] = '{
      WeightWidth'(2),
      WeightWidth'(2),
      WeightWidth'(3),
      WeightWidth'(3),
      WeightWidth'(4),
      WeightWidth'(4),
      WeightWidth'(5),
      WeightWidth'(6),
      WeightWidth'(6),
      WeightWidth'(7),
      WeightWidth'(8),
      WeightWidth'(9),
      WeightWidth'(11),
      WeightWidth'(12),
      WeightWidth'(13),
      WeightWidth'(15),
      WeightWidth'(16),
      WeightWidth'(17),
      WeightWidth'(19),
      WeightWidth'(20),
      WeightWidth'(21),
      WeightWidth'(23),
      WeightWidth'(24),
      WeightWidth'(25),
      WeightWidth'(26),
      WeightWidth'(26),
      WeightWidth'(27),
      WeightWidth'(28),
      WeightWidth'(28),
      WeightWidth'(29),
      WeightWidth'(29),
      WeightWidth'(30)
  };


  logic signed [PreambleSumWidth-1:0] preamble_sum_i;
  logic signed [PreambleSumWidth-1:0] preamble_sum_q;
  logic [PreambleSquareWidth-1:0] preamble_square;
  logic [PreambleCountWidth-1:0] preamble_count;
  logic [MomentCountWidth-1:0] data_count;
  logic signed [PreambleProductWidth-1:0] preamble_product_i;
  logic signed [PreambleProductWidth-1:0] preamble_product_q;
  logic signed [ScaledSquareWidth-1:0] scaled_square;
  logic [PreamblePowerWidth-1:0] preamble_signal[2];
  logic [ScaledSquareWidth-1:0] preamble_scaled;
  logic signed [ScaledSquareWidth:0] preamble_noise;
  logic [PreamblePowerWidth-1:0] preamble_signal_held;
  logic [5:0] preamble_msb[2][2];
  logic [TableIndexWidth-1:0] preamble_index[2];
  logic [1:0] preamble_clean;
  logic signed [LogWidth-1:0] preamble_log;
  logic signed [CountLogWidth:0] count_log_difference;
  logic [WeightWidth-1:0] weight;
  logic preamble_usable;
  logic signed [LogWidth-1:0] data_log;
  logic signed [LogWidth:0] log_difference;
  logic signed [PooledWidth-1:0] weighted;
  logic signed [LogWidth-1:0] pooled;
  logic empty_late;
  logic ceiling_late;

  // Mantissa table index of a power with its leading one at msb
  function automatic logic [TableIndexWidth-1:0] mantissa_index(input logic [47:0] value,
                                                                input logic [5:0] msb);
    logic [47:0] normalized;
    normalized = value << (6'd47 - msb);
    return TableIndexWidth'(normalized >> (47 - TableIndexWidth));
  endfunction

  // log2 of signal over noise in 1/64, from both leading ones and mantissa indices
  function automatic logic signed [LogWidth-1:0] log_ratio(
      input logic [5:0] signal_lead, input logic [5:0] noise_lead,
      input logic [TableIndexWidth-1:0] signal_entry,
      input logic [TableIndexWidth-1:0] noise_entry);
    return ((LogWidth'(signal_lead) - LogWidth'(noise_lead)) <<< 6) +
        LogWidth'(LogMantissa[signal_entry]) - LogWidth'(LogMantissa[noise_entry]);
  endfunction

  // Four times log2 of a count, from its leading one and the two bits after it
  function automatic logic [CountLogWidth-1:0] count_log(input logic [MomentCountWidth-1:0] count);
    logic [5:0] msb;
    logic [1:0] fraction;
    msb = leading_one(48'(count));
    fraction = 2'((MomentCountWidth + 2)'({count, 2'b0}) >> msb);
    return CountLogWidth'({msb, 2'b0}) + CountLogWidth'(fraction);
  endfunction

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
      preamble_sum_i <= preamble_sum_i_i;
      preamble_sum_q <= preamble_sum_q_i;
      preamble_square <= preamble_square_i;
      preamble_count <= preamble_count_i;
      data_count <= count_i;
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
    for (int set = 0; set < 2; set++) begin
      signal_index[set] <= mantissa_index(48'(signal_power[1][set]), signal_msb[0][set]);
      noise_index[set] <= mantissa_index(48'(noise_held[set]), noise_msb[0][set]);
      signal_msb[1][set] <= signal_msb[0][set];
      noise_msb[1][set] <= noise_msb[0][set];
      clean[1][set] <= clean[0][set];
    end
  end

  // log2 ratios in 1/64 with the filter loss
  always_ff @(posedge clk_i) begin
    for (int set = 0; set < 2; set++) begin
      ratio_log[set] <= log_ratio(signal_msb[1][set], noise_msb[1][set], signal_index[set],
                                  noise_index[set]) + LogWidth'(LossTable[offset_index_o]);
      clean[2][set] <= clean[1][set];
    end
  end

  // Preamble ratio, a stage behind the data ratios: sums squared and n S_2 over two stages,
  // signal and noise, leading ones, mantissas, log2 ratio
  sw_multiplier #(
      .AWidth(PreambleSumWidth),
      .BWidth(PreambleSumWidth)
  ) u_preamble_i (
      .clk_i    (clk_i),
      .a_i      (preamble_sum_i),
      .b_i      (preamble_sum_i),
      .product_o(preamble_product_i)
  );

  sw_multiplier #(
      .AWidth(PreambleSumWidth),
      .BWidth(PreambleSumWidth)
  ) u_preamble_q (
      .clk_i    (clk_i),
      .a_i      (preamble_sum_q),
      .b_i      (preamble_sum_q),
      .product_o(preamble_product_q)
  );

  sw_multiplier #(
      .AWidth (PreambleCountWidth + 1),
      .BWidth (PreambleSquareWidth),
      .BSigned(1'b0)
  ) u_preamble_square (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, preamble_count})),
      .b_i      (preamble_square),
      .product_o(scaled_square)
  );

  always_ff @(posedge clk_i) begin
    preamble_signal[0] <= PreamblePowerWidth'(preamble_product_i) +
        PreamblePowerWidth'(preamble_product_q);
    preamble_scaled <= ScaledSquareWidth'(scaled_square);
  end

  always_ff @(posedge clk_i) begin
    preamble_noise <= $signed({1'b0, preamble_scaled}) -
        $signed((ScaledSquareWidth + 1)'(preamble_signal[0]));
    preamble_signal[1] <= preamble_signal[0];
  end

  always_ff @(posedge clk_i) begin
    preamble_signal_held <= preamble_signal[1];
    preamble_msb[0][0] <= leading_one(48'(preamble_signal[1]));
    preamble_msb[0][1] <= leading_one(48'(preamble_noise));
    preamble_clean[0] <= !preamble_noise[ScaledSquareWidth] && (preamble_noise != '0);
  end

  always_ff @(posedge clk_i) begin
    preamble_index[0] <= mantissa_index(48'(preamble_signal_held), preamble_msb[0][0]);
    preamble_index[1] <= mantissa_index(48'(preamble_noise), preamble_msb[0][1]);
    preamble_msb[1] <= preamble_msb[0];
    preamble_clean[1] <= preamble_clean[0];
  end

  always_ff @(posedge clk_i) begin
    preamble_log <= log_ratio(preamble_msb[1][0], preamble_msb[1][1], preamble_index[0],
                              preamble_index[1]);
  end

  // Preamble weight from the two counts. These stages and the ones below hold for the eight
  // cycles between issues, so a stage may read any earlier one that is still on the same issue.
  always_ff @(posedge clk_i) begin
    count_log_difference <= $signed({1'b0, count_log(MomentCountWidth'(preamble_count))}) -
        $signed({1'b0, count_log(data_count)});
    preamble_usable <= preamble_count >= PreambleCountWidth'(PreambleMin) && !plain_only;
  end

  always_ff @(posedge clk_i) begin
    if (count_log_difference < -(CountLogWidth + 1)'(WeightIndexLimit)) begin
      weight <= WeightTable[0];
    end else if (count_log_difference >= (CountLogWidth + 1)'(WeightIndexLimit)) begin
      weight <= WeightTable[2**WeightIndexWidth-1];
    end else begin
      weight <= WeightTable[WeightIndexWidth'(count_log_difference +
                                              (CountLogWidth + 1)'(WeightIndexLimit))];
    end
  end

  // Data reading in log2, the larger ratio. Each set can only read low from its own flaw, the
  // plain one from the ISI it keeps and the equalized one from its taps' noise, so the larger is
  // taken. The equalized set has no samples over the first four symbols, and the preamble pools
  // only once it has.
  always_ff @(posedge clk_i) begin
    data_log <= (!plain[4] && (ratio_log[1] > ratio_log[0])) ? ratio_log[1] : ratio_log[0];
    ceiling_late <= clean[2][0] || (!plain[4] && clean[2][1]);
    empty_late <= empty[5];
  end

  // Pooled reading, data + w (preamble - data)
  always_ff @(posedge clk_i) begin
    log_difference <= (preamble_usable && preamble_clean[1]) ?
        (LogWidth + 1)'(preamble_log) - (LogWidth + 1)'(data_log) : '0;
  end

  sw_multiplier #(
      .AWidth (LogWidth + 1),
      .BWidth (WeightWidth),
      .BSigned(1'b0)
  ) u_weight (
      .clk_i    (clk_i),
      .a_i      (log_difference),
      .b_i      (weight),
      .product_o(weighted)
  );

  always_ff @(posedge clk_i) begin
    pooled <= data_log + LogWidth'((weighted + PooledWidth'(2 ** (WeightFraction - 1))) >>>
                                   WeightFraction);
  end

  // Quarter dB, twelve cycles after the load
  always_ff @(posedge clk_i) begin
    logic signed [LogWidth+8:0] scaled;
    scaled = ((LogWidth + 9)'(pooled) <<< 7) + ((LogWidth + 9)'(pooled) <<< 6) +
        (LogWidth + 9)'(pooled) + (LogWidth + 9)'(512);
    if (empty_late) begin
      esn0_o <= '0;
    end else if (ceiling_late) begin
      esn0_o <= EsN0Width'(EsN0Ceiling);
    end else begin
      esn0_o <= EsN0Width'(scaled >>> 10);
    end
  end

endmodule
