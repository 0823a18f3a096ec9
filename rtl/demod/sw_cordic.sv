// Pipelined CORDIC derotator, one iteration per stage. The first stage turns the sample by
// whole quarter cycles so the iterations only cover plus or minus 1/8 cycle. The output keeps
// the CORDIC gain of about 1.647 and is rounded to whole LSBs. An item marked as a vector is
// turned onto the real axis instead, and its angle leaves with it.

module sw_cordic
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_interp_if.sink    interp,
    sw_demod_rotated_if.source rotated
);

  localparam int unsigned Iterations = 14;
  localparam int unsigned Guard = 2;
  localparam int unsigned Width = FarrowWidth + Guard + 2;
  localparam int unsigned OutputShift = Guard + 2;
  localparam int signed OutputMax = 2 ** (InterpWidth - 1) - 1;

  // atan(2^-i) in 2^-20 cycles
  localparam logic signed [AngleWidth-1:0] Arctangent[Iterations] = '{
      20'sd131072,
      20'sd77376,
      20'sd40884,
      20'sd20753,
      20'sd10417,
      20'sd5213,
      20'sd2607,
      20'sd1304,
      20'sd652,
      20'sd326,
      20'sd163,
      20'sd81,
      20'sd41,
      20'sd20
  };

  logic signed [Width-1:0] x[Iterations+1];
  logic signed [Width-1:0] y[Iterations+1];
  logic signed [AngleWidth-1:0] angle[Iterations+1];
  logic [2:0] index[Iterations+1];
  logic [Iterations:0] vector;
  logic [Iterations:0] valid;

  // Quarter turns
  always_ff @(posedge clk_i) begin
    logic [CordicPhaseWidth-1:0] rounded;
    logic [1:0] quadrant;
    logic signed [Width-1:0] in_i;
    logic signed [Width-1:0] in_q;
    rounded = interp.phase + (CordicPhaseWidth'(1) << (CordicPhaseWidth - 3));
    quadrant = 2'(rounded >> (CordicPhaseWidth - 2));
    // A vector goes to the right half plane, where the iterations reach it
    if (interp.vector) begin
      quadrant = !interp.i[FarrowWidth-1] ? 2'd0 : (interp.q[FarrowWidth-1] ? 2'd3 : 2'd1);
    end
    in_i = Width'(interp.i) <<< Guard;
    in_q = Width'(interp.q) <<< Guard;
    unique case (quadrant)
      2'd0: begin
        x[0] <= in_i;
        y[0] <= in_q;
      end
      2'd1: begin
        x[0] <= in_q;
        y[0] <= -in_i;
      end
      2'd2: begin
        x[0] <= -in_i;
        y[0] <= -in_q;
      end
      default: begin
        x[0] <= -in_q;
        y[0] <= in_i;
      end
    endcase
    if (interp.vector) begin
      angle[0] <= -AngleWidth'({quadrant, (AngleWidth - 2)'(0)});
    end else begin
      angle[0] <= AngleWidth'($signed(interp.phase - {quadrant, (CordicPhaseWidth - 2)'(0)})) <<< 2;
    end
    index[0]  <= interp.index;
    vector[0] <= interp.vector;
  end

  // Iterations
  for (genvar stage = 0; stage < Iterations; stage++) begin : g_stage
    logic clockwise;

    assign clockwise = vector[stage] ? !y[stage][Width-1] : !angle[stage][AngleWidth-1];

    always_ff @(posedge clk_i) begin
      if (clockwise) begin
        x[stage+1] <= x[stage] + (y[stage] >>> stage);
        y[stage+1] <= y[stage] - (x[stage] >>> stage);
        angle[stage+1] <= angle[stage] - Arctangent[stage];
      end else begin
        x[stage+1] <= x[stage] - (y[stage] >>> stage);
        y[stage+1] <= y[stage] + (x[stage] >>> stage);
        angle[stage+1] <= angle[stage] + Arctangent[stage];
      end
      index[stage+1]  <= index[stage];
      vector[stage+1] <= vector[stage];
    end
  end

  // Round and saturate
  function automatic logic signed [InterpWidth-1:0] round_saturate(
      input logic signed [Width-1:0] value);
    logic signed [Width-1:0] rounded;
    rounded = (value + (Width'(1) <<< (OutputShift - 1))) >>> OutputShift;
    if (rounded > Width'(OutputMax)) begin
      return InterpWidth'(OutputMax);
    end else if (rounded < -Width'(OutputMax)) begin
      return -InterpWidth'(OutputMax);
    end
    return InterpWidth'(rounded);
  endfunction

  always_ff @(posedge clk_i) begin
    rotated.value.i <= round_saturate(x[Iterations]);
    rotated.value.q <= round_saturate(y[Iterations]);
    rotated.index   <= index[Iterations];
    rotated.angle   <= vector[Iterations] ? -angle[Iterations] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
      rotated.valid <= 1'b0;
    end else begin
      valid <= {valid[Iterations-1:0], interp.valid};
      rotated.valid <= valid[Iterations];
    end
  end

endmodule
