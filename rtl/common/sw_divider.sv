// Sequential unsigned divider, one quotient bit per cycle. A request is taken only when idle.

module sw_divider #(
    parameter int unsigned Width = 16,
    parameter int unsigned QuotientWidth = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [        Width-1:0] numerator_i,
    input  logic [        Width-1:0] denominator_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [QuotientWidth-1:0] quotient_o
);

  // The quotient is the fraction numerator / denominator in QuotientWidth bits,
  // valid for numerator < denominator.
  localparam int unsigned StepWidth = $clog2(QuotientWidth + 1);

  logic [Width-1:0] remainder;
  logic [Width-1:0] denominator;
  logic [StepWidth-1:0] steps_left;
  logic [Width:0] trial;

  assign trial  = {remainder[Width-1:0], 1'b0} - {1'b0, denominator};
  assign busy_o = (steps_left != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      steps_left  <= '0;
      done_o      <= 1'b0;
      remainder   <= '0;
      denominator <= '0;
      quotient_o  <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i && !busy_o) begin
        remainder   <= numerator_i;
        denominator <= denominator_i;
        quotient_o  <= '0;
        steps_left  <= StepWidth'(QuotientWidth);
      end else if (busy_o) begin
        if (!trial[Width]) begin
          remainder <= trial[Width-1:0];
        end else begin
          remainder <= {remainder[Width-2:0], 1'b0};
        end
        quotient_o <= {quotient_o[QuotientWidth-2:0], !trial[Width]};
        steps_left <= steps_left - 1'b1;
        done_o     <= (steps_left == StepWidth'(1));
      end
    end
  end

endmodule
