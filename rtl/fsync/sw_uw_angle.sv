// Angle atan2(y, x) of the UW candidate or of a preamble point. A vectoring CORDIC with one
// iteration per registered stage turns (x, y) onto the positive x axis and adds up the turns.
// The caller keeps x from being negative (the candidate's oriented in-phase metric, or a point
// folded by half a cycle), so the angle stays inside +/-90 degrees and needs no pre-rotation.

module sw_uw_angle
  import sw_fsync_pkg::MetricWidth, sw_fsync_pkg::AngleIterations;
#(
    parameter int unsigned AngleWidth = 16,
    parameter int unsigned InputWidth = MetricWidth
) (
    input logic clk_i,

    input logic                         load_i,
    input logic signed [InputWidth-1:0] x_i,
    input logic signed [InputWidth-1:0] y_i,

    output logic signed [AngleWidth-1:0] angle_o
);

  // Two bits of growth for the CORDIC gain and the first turn, three guard bits
  localparam int unsigned GuardBits = 3;
  localparam int unsigned VectorWidth = InputWidth + 2 + GuardBits;
  localparam int unsigned SumGuardBits = 2;
  localparam int unsigned SumWidth = AngleWidth + SumGuardBits;

  typedef logic signed [VectorWidth-1:0] vector_t;
  typedef logic signed [SumWidth-1:0] angle_sum_t;

  // atan(2^-i) in 2^18 per cycle
  localparam angle_sum_t Arctangent[AngleIterations] = '{
      angle_sum_t'(32768),
      angle_sum_t'(19344),
      angle_sum_t'(10221),
      angle_sum_t'(5188),
      angle_sum_t'(2604),
      angle_sum_t'(1303),
      angle_sum_t'(652),
      angle_sum_t'(326),
      angle_sum_t'(163),
      angle_sum_t'(81),
      angle_sum_t'(41),
      angle_sum_t'(20)
  };

  vector_t x[AngleIterations+1];
  vector_t y[AngleIterations+1];
  angle_sum_t angle[AngleIterations+1];

  // Inputs are held from one candidate to the next, so the last stage holds its result from
  // AngleIterations cycles after the load until the next load comes through
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x[0] <= vector_t'(x_i) <<< GuardBits;
      y[0] <= vector_t'(y_i) <<< GuardBits;
    end
  end

  assign angle[0] = '0;

  for (genvar iteration = 0; iteration < AngleIterations; iteration++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (y[iteration] >= 0) begin
        x[iteration+1] <= x[iteration] + (y[iteration] >>> iteration);
        y[iteration+1] <= y[iteration] - (x[iteration] >>> iteration);
        angle[iteration+1] <= angle[iteration] + Arctangent[iteration];
      end else begin
        x[iteration+1] <= x[iteration] - (y[iteration] >>> iteration);
        y[iteration+1] <= y[iteration] + (x[iteration] >>> iteration);
        angle[iteration+1] <= angle[iteration] - Arctangent[iteration];
      end
    end
  end

  assign angle_o = AngleWidth'((angle[AngleIterations] + angle_sum_t'(2 ** (SumGuardBits - 1)))
                               >>> SumGuardBits);

  // The final vector is the magnitude times the CORDIC gain, which we do not need
  /* verilator lint_off UNUSEDSIGNAL */
  vector_t unused_vector[2];
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_vector[0] = x[AngleIterations];
  assign unused_vector[1] = y[AngleIterations];

endmodule
