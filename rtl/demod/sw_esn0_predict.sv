// Front end of the Es/N0 equalizer. From the context on the issue it sums the taps, each signed
// by its regressor, into the ISI that the back end will take off the delayed samples of both
// rails. The Q rail's last tap waits for the present I decision, so its sum leaves it out.

module sw_esn0_predict
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              load_i,
    input  cplx_t       [ EqualizerDelay-1:0] delayed_i,
    input  logic        [ EqualizerDelay-2:0] past_sign_i_i,
    input  logic        [ EqualizerDelay-1:0] past_sign_q_i,
    input  tap_t        [  EqualizerTaps-1:0] taps_i,
    output logic signed [PredictionWidth-1:0] prediction_i_o,
    output logic signed [PredictionWidth-1:0] prediction_q_o
);

  localparam int unsigned TermWidth = TapWidth + 1;
  localparam int unsigned SumWidth = TapWidth + 4;

  logic signed [TermWidth-1:0] term_i[  EqualizerTaps];
  logic signed [TermWidth-1:0] term_q[  EqualizerTaps];
  logic signed [ SumWidth-1:0] pair_i[EqualizerTaps/2];
  logic signed [ SumWidth-1:0] pair_q[EqualizerTaps/2];
  logic signed [ SumWidth-1:0] quad_i[EqualizerTaps/4];
  logic signed [ SumWidth-1:0] quad_q[EqualizerTaps/4];

  // Signed taps, straight from the issue registers
  always_ff @(posedge clk_i) begin
    logic [EqualizerTaps-1:0] signs_i;
    logic [EqualizerTaps-1:0] signs_q;
    if (load_i) begin
      {signs_q, signs_i} = regressor_signs(delayed_i, past_sign_i_i, past_sign_q_i);
      for (int tap = 0; tap < EqualizerTaps; tap++) begin
        term_i[tap] <= signs_i[tap] ? -TermWidth'(taps_i[tap]) : TermWidth'(taps_i[tap]);
        if (tap == CrossTaps - 1) begin
          term_q[tap] <= '0;
        end else begin
          term_q[tap] <= signs_q[tap] ? -TermWidth'(taps_i[tap]) : TermWidth'(taps_i[tap]);
        end
      end
    end
  end

  // Adder tree
  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < EqualizerTaps / 2; pair++) begin
      pair_i[pair] <= SumWidth'(term_i[2*pair]) + SumWidth'(term_i[2*pair+1]);
      pair_q[pair] <= SumWidth'(term_q[2*pair]) + SumWidth'(term_q[2*pair+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int quad = 0; quad < EqualizerTaps / 4; quad++) begin
      quad_i[quad] <= pair_i[2*quad] + pair_i[2*quad+1];
      quad_q[quad] <= pair_q[2*quad] + pair_q[2*quad+1];
    end
  end

  // The sums settle three cycles after the load and hold until three cycles after the next
  // one, which covers the record push eight cycles after the load
  always_ff @(posedge clk_i) begin
    prediction_i_o <= PredictionWidth'((quad_i[0] + quad_i[1] + quad_i[2]) >>> TapFraction);
    prediction_q_o <= PredictionWidth'((quad_q[0] + quad_q[1] + quad_q[2]) >>> TapFraction);
  end

endmodule
