// Peak search over the FFT bins of one frame. Bin powers are written to one of two banks while
// the strongest bin within the acquisition range and the total power are tracked. After the
// frame the two neighbours of the peak are read back, a parabola through the three powers
// refines the frequency, and the peak test compares 8 times the peak with the total. A frame
// whose total is zero fails.

module sw_acq_peak #(
    parameter int unsigned ChannelIndexWidth = 5
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      in_valid_i,
    input  logic        [   sw_acq_pkg::BinWidth-1:0] in_position_i,
    input  logic        [   sw_acq_pkg::BinWidth-1:0] in_bin_i,
    input  logic signed [sw_acq_pkg::FftOutWidth-1:0] in_re_i,
    input  logic signed [sw_acq_pkg::FftOutWidth-1:0] in_im_i,
    input  logic        [      ChannelIndexWidth-1:0] frame_channel_i,
    input  logic        [  sw_pkg::AcqRangeWidth-1:0] frame_range_i,
    output logic                                      busy_o,
    output logic                                      result_valid_o,
    output logic        [      ChannelIndexWidth-1:0] result_channel_o,
    output logic                                      result_pass_o,
    output logic signed [      sw_pkg::FreqWidth-1:0] result_freq_o
);

  import sw_pkg::*;
  import sw_acq_pkg::*;

  localparam int unsigned ComponentWidth = BinPowerWidth / 2;
  localparam int unsigned SquareWidth = 2 * ComponentWidth;
  localparam int unsigned SignedBinWidth = BinWidth + 1;
  localparam int unsigned TermWidth = BinPowerWidth;
  localparam int unsigned StoredWidth = BinPowerWidth - 2;
  localparam int unsigned SplitBit = 20;
  localparam int unsigned BinFreqShift = FreqWidth - BinWidth;
  localparam int unsigned DeltaShift = BinFreqShift - QuotientWidth;
  localparam logic [QuotientWidth-1:0] HalfBin = QuotientWidth'(1) << (QuotientWidth - 1);

  typedef enum logic [3:0] {
    PostIdle,
    PostReadLow,
    PostReadHigh,
    PostTerms,
    PostSplit,
    PostDecide,
    PostNormalize,
    PostDivide,
    PostScale,
    PostFinish
  } post_state_e;

  // Round to 16 bits and find the signed bin
  logic stage1_valid;
  logic stage1_first;
  logic stage1_last;
  logic [BinWidth-1:0] stage1_bin;
  logic signed [SignedBinWidth-1:0] stage1_k;
  logic stage1_in_range;
  logic [ChannelIndexWidth-1:0] stage1_channel;
  logic signed [ComponentWidth-1:0] stage1_re;
  logic signed [ComponentWidth-1:0] stage1_im;
  logic signed [SignedBinWidth-1:0] in_k;
  logic [SignedBinWidth-1:0] in_k_magnitude;
  logic signed [ComponentWidth-1:0] round_re;
  logic signed [ComponentWidth-1:0] round_im;

  assign in_k = in_bin_i[BinWidth-1] ? $signed({1'b1, in_bin_i}) : $signed({1'b0, in_bin_i});
  assign in_k_magnitude = in_k[SignedBinWidth-1] ? -in_k : in_k;
  assign round_re = ComponentWidth'((in_re_i + FftOutWidth'(1 << (BinRoundShift - 1))) >>> BinRoundShift);
  assign round_im = ComponentWidth'((in_im_i + FftOutWidth'(1 << (BinRoundShift - 1))) >>> BinRoundShift);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_first    <= (in_position_i == '0);
    stage1_last     <= (in_position_i == '1);
    stage1_bin      <= in_bin_i;
    stage1_k        <= in_k;
    stage1_in_range <= (in_k_magnitude <= SignedBinWidth'(frame_range_i));
    stage1_channel  <= frame_channel_i;
    stage1_re       <= round_re;
    stage1_im       <= round_im;
  end

  // Bin power
  logic signed [SquareWidth-1:0] square_re;
  logic signed [SquareWidth-1:0] square_im;
  logic [2:0] power_valid;
  logic [2:0] power_first;
  logic [2:0] power_last;
  logic [BinWidth-1:0] power_bin[3];
  logic signed [SignedBinWidth-1:0] power_k[3];
  logic [2:0] power_in_range;
  logic [ChannelIndexWidth-1:0] power_channel[3];
  logic [BinPowerWidth-1:0] power;

  sw_multiplier #(
      .AWidth(ComponentWidth),
      .BWidth(ComponentWidth)
  ) u_square_re (
      .clk_i    (clk_i),
      .a_i      (stage1_re),
      .b_i      (stage1_re),
      .product_o(square_re)
  );

  sw_multiplier #(
      .AWidth(ComponentWidth),
      .BWidth(ComponentWidth)
  ) u_square_im (
      .clk_i    (clk_i),
      .a_i      (stage1_im),
      .b_i      (stage1_im),
      .product_o(square_im)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      power_valid <= '0;
    end else begin
      power_valid <= {power_valid[1:0], stage1_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    power_first      <= {power_first[1:0], stage1_first};
    power_last       <= {power_last[1:0], stage1_last};
    power_in_range   <= {power_in_range[1:0], stage1_in_range};
    power_bin[0]     <= stage1_bin;
    power_k[0]       <= stage1_k;
    power_channel[0] <= stage1_channel;
    for (int stage = 1; stage < 3; stage++) begin
      power_bin[stage]     <= power_bin[stage-1];
      power_k[stage]       <= power_k[stage-1];
      power_channel[stage] <= power_channel[stage-1];
    end
    if (power_valid[1]) begin
      power <= BinPowerWidth'(square_re) + BinPowerWidth'(square_im);
    end
  end

  // Banks, running total and best bin
  logic stream_bank;
  logic [BinPowerWidth-1:0] sum_low;
  logic sum_carry;
  logic [FftStages-1:0] sum_high;
  logic [BinPowerWidth-1:0] best_power;
  logic signed [SignedBinWidth-1:0] best_k;
  logic frame_done;
  logic [ChannelIndexWidth-1:0] done_channel;
  logic take_best;

  assign take_best = power_in_range[2] && ((power > best_power)
      || (power == best_power && power_k[2] < best_k));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stream_bank <= 1'b0;
      frame_done  <= 1'b0;
    end else begin
      frame_done <= power_valid[2] && power_last[2];
      if (power_valid[2] && power_last[2]) begin
        stream_bank <= !stream_bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_valid[2] && power_last[2]) begin
      done_channel <= power_channel[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_valid[2]) begin
      if (power_first[2]) begin
        {sum_carry, sum_low} <= {1'b0, power};
        sum_high             <= '0;
        best_power           <= power;
        best_k               <= power_k[2];
      end else begin
        {sum_carry, sum_low} <= {1'b0, sum_low} + {1'b0, power};
        sum_high             <= sum_high + FftStages'(sum_carry);
        if (take_best) begin
          best_power <= power;
          best_k     <= power_k[2];
        end
      end
    end
  end

  // Post-processing after each frame
  post_state_e post_state;
  logic post_bank;
  logic [ChannelIndexWidth-1:0] post_channel;
  logic signed [SignedBinWidth-1:0] post_k;
  logic [BinPowerWidth-1:0] post_peak;
  logic [PowerSumWidth-1:0] post_sum;
  logic [StoredWidth-1:0] post_low;
  logic post_read;
  logic [BinWidth-1:0] post_address;
  logic [StoredWidth-1:0] bank_rdata[2];
  logic [StoredWidth-1:0] read_power;
  logic signed [TermWidth-1:0] term_low;
  logic signed [TermWidth-1:0] term_high;
  logic signed [TermWidth-1:0] numerator;
  logic signed [TermWidth-1:0] curvature;
  logic [TermWidth-1:0] numerator_magnitude;
  logic clamp;
  logic clamped;
  logic [TermWidth-1:0] divide_numerator;
  logic [TermWidth-1:0] divide_denominator;
  logic test_high_greater;
  logic test_high_equal;
  logic test_low_ge;
  logic test_power;
  logic divider_start;
  logic divider_busy;
  logic divider_done;
  logic [QuotientWidth-1:0] quotient;
  logic [QuotientWidth-1:0] delta_magnitude;
  logic signed [PowerSumWidth-1:0] scaled_peak;
  logic signed [FreqWidth-1:0] delta_freq;

  assign busy_o = (post_state != PostIdle) || divider_busy;
  assign read_power = bank_rdata[post_bank];
  assign scaled_peak = PowerSumWidth'(post_peak) << PeakTestShift;
  assign clamp = (curvature <= 0) || (numerator_magnitude > TermWidth'(curvature));

  always_comb begin
    post_read = 1'b0;
    post_address = BinWidth'(post_k);
    if (post_state == PostReadLow) begin
      post_read = 1'b1;
      post_address = BinWidth'(post_k - 1'b1);
    end else if (post_state == PostReadHigh) begin
      post_read = 1'b1;
      post_address = BinWidth'(post_k + 1'b1);
    end
  end

  // Each bank is just under the macro size, but in flops its write decode and read mux cost
  // far more area than a register file
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    sw_ram_1r1w #(
        .Depth      (FftPoints),
        .Width      (StoredWidth),
        .AlwaysMacro(1'b1)
    ) u_bank (
        .clk_i          (clk_i),
        .read_i         (post_read && (post_bank == bank[0])),
        .read_address_i (post_address),
        .rdata_o        (bank_rdata[bank]),
        .write_i        (power_valid[2] && (stream_bank == bank[0])),
        .write_address_i(power_bin[2]),
        .wdata_i        (power[BinPowerWidth-1:BinPowerWidth-StoredWidth])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      post_state     <= PostIdle;
      divider_start  <= 1'b0;
      result_valid_o <= 1'b0;
    end else begin
      divider_start  <= 1'b0;
      result_valid_o <= 1'b0;
      case (post_state)
        PostIdle: begin
          if (frame_done) begin
            post_state <= PostReadLow;
          end
        end
        PostReadLow:  post_state <= PostReadHigh;
        PostReadHigh: post_state <= PostTerms;
        PostTerms:    post_state <= PostSplit;
        PostSplit:    post_state <= PostDecide;
        PostDecide: begin
          if (clamp) begin
            post_state <= PostScale;
          end else begin
            post_state <= PostNormalize;
          end
        end
        PostNormalize: begin
          if (divide_denominator[TermWidth-1:DivideWidth] == '0) begin
            post_state    <= PostDivide;
            divider_start <= 1'b1;
          end
        end
        PostDivide: begin
          if (divider_done) begin
            post_state <= PostScale;
          end
        end
        PostScale:    post_state <= PostFinish;
        PostFinish: begin
          post_state     <= PostIdle;
          result_valid_o <= 1'b1;
        end
        default:      post_state <= PostIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (post_state)
      PostIdle: begin
        post_bank    <= !stream_bank;
        post_channel <= done_channel;
        post_k       <= best_k;
        post_peak    <= best_power;
        post_sum     <= {sum_high + FftStages'(sum_carry), sum_low};
      end
      PostReadHigh: post_low <= read_power;
      PostTerms: begin
        term_low <= $signed({2'b00, post_peak[BinPowerWidth-1:2]}) - $signed({2'b00, post_low});
        term_high <= $signed({2'b00, post_peak[BinPowerWidth-1:2]}) - $signed({2'b00, read_power});
        test_high_greater <= scaled_peak[PowerSumWidth-1:SplitBit] > post_sum[PowerSumWidth-1:SplitBit];
        test_high_equal   <= scaled_peak[PowerSumWidth-1:SplitBit] == post_sum[PowerSumWidth-1:SplitBit];
        test_low_ge <= scaled_peak[SplitBit-1:0] >= post_sum[SplitBit-1:0];
        test_power <= post_sum != '0;
      end
      PostSplit: begin
        numerator <= term_low - term_high;
        numerator_magnitude <= (term_low < term_high) ? term_high - term_low : term_low - term_high;
        curvature <= term_low + term_high;
      end
      PostDecide: begin
        clamped            <= clamp;
        divide_numerator   <= numerator_magnitude;
        divide_denominator <= TermWidth'(curvature) << 1;
      end
      PostNormalize: begin
        if (divide_denominator[TermWidth-1:DivideWidth] != '0) begin
          divide_numerator   <= divide_numerator >> 1;
          divide_denominator <= divide_denominator >> 1;
        end
      end
      default:      ;
    endcase
  end

  sw_divider #(
      .Width        (DivideWidth),
      .QuotientWidth(QuotientWidth)
  ) u_divider (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (divider_start),
      .numerator_i  (divide_numerator[DivideWidth-1:0]),
      .denominator_i(divide_denominator[DivideWidth-1:0]),
      .busy_o       (divider_busy),
      .done_o       (divider_done),
      .quotient_o   (quotient)
  );

  // A curvature that is not positive, or a ratio past half a bin, means a neighbour outside the
  // range is stronger than the peak. The estimate is then clamped half a bin towards it.
  assign delta_magnitude = !clamped ? quotient : (numerator == 0) ? '0 : HalfBin;

  always_ff @(posedge clk_i) begin
    if (post_state == PostScale) begin
      delta_freq <= numerator[TermWidth-1] ? -(FreqWidth'(delta_magnitude) << DeltaShift)
          : (FreqWidth'(delta_magnitude) << DeltaShift);
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_state == PostFinish) begin
      result_channel_o <= post_channel;
      result_pass_o    <= test_power && (test_high_greater || (test_high_equal && test_low_ge));
      result_freq_o    <= (FreqWidth'(post_k) <<< BinFreqShift) + delta_freq;
    end
  end

endmodule
