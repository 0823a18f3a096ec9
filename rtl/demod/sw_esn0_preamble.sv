// Data-aided Es/N0 moments over the tracked preamble: the signed sums of I(tau) and Q(tau + 2)
// and the sum of their squares. The preamble is an unmodulated carrier, so through the matched
// filter it keeps its level at any offset in the range and carries no ISI, and a steady phase
// error only turns the two means. Each sample enters four symbols after it was taken, from the
// context's delayed samples, and the sums stop for good once a rail of the present point falls
// well below zero or the data score has seen data, so the UW chips still in flight stay out.

module sw_esn0_preamble
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  preamble_moments_t                        moments_i,
    input  cplx_t                                    oldest_i,
    input  logic              [  SymbolCountWidth-1:0] symbol_count_i,
    input  logic              [        LevelWidth-1:0] amplitude_i,
    input  logic                                     data_seen_i,
    input  logic                                     uw_found_i,
    input  logic                                     uw_seen_i,
    output preamble_moments_t                        moments_o
);

  localparam int unsigned ProductWidth = 2 * InterpWidth;
  // A quarter of the amplitude, which is 2A with four fraction bits
  localparam int unsigned StopShift = 6;

  logic [2:0] valid;
  logic stop;
  logic enter;
  logic discard;
  logic signed [InterpWidth-1:0] sample_i;
  logic signed [InterpWidth-1:0] sample_q;
  logic signed [ProductWidth-1:0] square_i;
  logic signed [ProductWidth-1:0] square_q;
  logic [1:0] stop_held;
  logic [1:0] enter_held;
  logic [1:0] discard_held;

  function automatic logic below(input logic signed [InterpWidth-1:0] value,
                                 input logic [InterpWidth-2:0] limit);
    return value < -$signed({1'b0, limit});
  endfunction

  // Stop test on the present point, and the place of the sample four symbols back. Before the UW
  // the context's data flag still holds the data score's verdict.
  always_ff @(posedge clk_i) begin
    logic [InterpWidth-2:0] limit;
    if (measure.valid) begin
      limit = (InterpWidth - 1)'(amplitude_i >> StopShift);
      stop <= !uw_found_i && (data_seen_i ||
          (symbol_count_i >= SymbolCountWidth'(PreambleStopFirst) &&
           (below(measure.interp[1].i, limit) || below(measure.interp[1].q, limit) ||
            below(measure.interp[3].i, limit) || below(measure.interp[3].q, limit))));
      enter <= !uw_found_i &&
          symbol_count_i >= SymbolCountWidth'(PreambleFirst + EqualizerDelay) &&
          symbol_count_i < SymbolCountWidth'(PreambleEnd + EqualizerDelay);
      discard <= uw_found_i && !uw_seen_i && symbol_count_i > SymbolCountWidth'(PreambleUwLimit);
      sample_i <= oldest_i.i;
      sample_q <= oldest_i.q;
    end
  end

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_square_i (
      .clk_i    (clk_i),
      .a_i      (sample_i),
      .b_i      (sample_i),
      .product_o(square_i)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_square_q (
      .clk_i    (clk_i),
      .a_i      (sample_q),
      .b_i      (sample_q),
      .product_o(square_q)
  );

  always_ff @(posedge clk_i) begin
    stop_held <= {stop_held[0], stop};
    enter_held <= {enter_held[0], enter};
    discard_held <= {discard_held[0], discard};
  end

  // Sums
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      moments_o <= moments_i;
      if (discard_held[1]) begin
        moments_o <= '0;
        moments_o.stopped <= 1'b1;
      end else if (stop_held[1]) begin
        moments_o.stopped <= 1'b1;
      end else if (enter_held[1] && !moments_i.stopped) begin
        moments_o.count <= moments_i.count + 1'b1;
        moments_o.sum_i <= moments_i.sum_i + PreambleSumWidth'(sample_i);
        moments_o.sum_q <= moments_i.sum_q + PreambleSumWidth'(sample_q);
        moments_o.square <= moments_i.square + PreambleSquareWidth'(square_i) +
            PreambleSquareWidth'(square_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
    end else begin
      valid <= {valid[1:0], measure.valid};
    end
  end

endmodule
