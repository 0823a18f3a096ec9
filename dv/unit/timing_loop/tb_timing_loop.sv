// Timing loop unit testbench: the integrator alone moves tau over its whole range

module tb_timing_loop #(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
);
  import sw_pkg::*;
  import sw_demod_pkg::*;

  localparam int Cases = 4000;
  localparam longint SampleUnit = 64'd65536;
  // Half a sample per symbol, in 2^-16 samples
  localparam longint CorrectionMax = SampleUnit / 2;
  // Integrator limits, in 2^-24 samples per symbol
  localparam longint IntegratorMax = (64'sd1 <<< (TimingIntegratorWidth - 1)) - 1;
  localparam longint IntegratorMin = -(64'sd1 <<< (TimingIntegratorWidth - 1));
  localparam longint NormErrorMax = (64'sd1 <<< 16) - 1;
  localparam int SaturationSymbols = 64;
  localparam int ReverseSymbols = 32;

  logic clk;
  logic rst_n;
  int failures;
  int cycle;

  logic [MuWidth-1:0] mu;
  logic signed [TimingIntegratorWidth-1:0] integrator;
  logic [LevelWidth-1:0] amplitude;
  logic uw_found;
  logic [LockActivityWidth-1:0] activity;
  logic [MuWidth-1:0] mu_out;
  logic signed [TimingIntegratorWidth-1:0] integrator_out;
  logic [StepWidth-1:0] advance;

  sw_demod_measure_if measure ();

  sw_timing_loop u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .measure     (measure.sink),
      .mu_i        (mu),
      .integrator_i(integrator),
      .amplitude_i (amplitude),
      .uw_found_i  (uw_found),
      .uw_seen_i   (1'b1),
      .activity_i  (activity),
      .mu_o        (mu_out),
      .integrator_o(integrator_out),
      .advance_o   (advance)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Cycle watchdog
  localparam int WatchdogCycles = 200_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      $display("FAIL timing_loop: watchdog, no verdict after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  function automatic void fail(input string message);
    failures++;
    if (failures < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Integrators spread over the whole range, with more near its ends and near 1/8 sample
  function automatic longint pick_integrator(int index);
    longint value;
    case (index % 4)
      0: return longint'($signed(TimingIntegratorWidth'($urandom)));
      1: value = 64'sd1 << (TimingIntegratorWidth - 3);
      2: value = (64'sd1 << (TimingIntegratorWidth - 1)) - 1;
      default: value = 64'sd1 << (TimingIntegratorWidth - 4);
    endcase
    value = value + longint'($urandom_range(4096, 0)) - 2048;
    if (value > (64'sd1 << (TimingIntegratorWidth - 1)) - 1)
      value = (64'sd1 << (TimingIntegratorWidth - 1)) - 1;
    return ($urandom_range(1, 0) != 0) ? value : -value;
  endfunction

  typedef struct {
    longint integrator;
    longint step;
  } loop_update_t;

  function automatic longint clamp(longint value, longint low, longint high);
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  // Both filter shifts round to nearest, the integral one with ties away from zero
  function automatic longint round_away(longint value, int shift);
    longint half;
    half = 64'sd1 <<< (shift - 1);
    return (value < 0) ? -((-value + half) >>> shift) : ((value + half) >>> shift);
  endfunction

  function automatic longint round_step(longint value);
    return (value + (64'sd1 <<< (TimingIntegratorWidth - MuWidth - 1))) >>>
        (TimingIntegratorWidth - MuWidth);
  endfunction

  // Reference loop update of one tracked symbol
  function automatic loop_update_t reference_update(
      input cplx_t [NumInterp-1:0] points, input longint level, input longint integrator_in);
    loop_update_t update;
    longint error;
    longint norm;
    int level_msb;

    // Early-late error on both rails
    error = ((points[1].i < 0) ? -1 : 1) * (longint'(points[2].i) - longint'(points[0].i)) +
        ((points[3].q < 0) ? -1 : 1) * (longint'(points[4].q) - longint'(points[2].q));

    // Normalized by the amplitude's leading one
    level_msb = 0;
    while (level_msb < 47 && (level >>> (level_msb + 1)) != 0) level_msb++;
    norm = clamp((error <<< 16) >>> level_msb, -NormErrorMax, NormErrorMax);

    // Proportional-integral filter and step limit
    update.integrator = clamp(integrator_in + round_away(norm, -TimingKi), IntegratorMin,
                              IntegratorMax);
    update.step = clamp(round_step(update.integrator + (norm <<< TimingKp)), -CorrectionMax,
                        CorrectionMax);
    return update;
  endfunction

  // A full-scale early-late error of the given sign, on the I rail only
  function automatic cplx_t [NumInterp-1:0] constant_error(int direction);
    cplx_t [NumInterp-1:0] points;
    points = '0;
    points[1].i = InterpWidth'(4000);
    points[0].i = InterpWidth'(-4000 * direction);
    points[2].i = InterpWidth'(4000 * direction);
    return points;
  endfunction

  // One symbol through the loop with the integrator fed back as the context store does
  task automatic stream_symbol(input int direction, inout longint reference, input string phase);
    loop_update_t update;
    longint position;
    longint expected;
    @(negedge clk);
    uw_found = 1'b1;
    mu = MuWidth'($urandom);
    amplitude = LevelWidth'(64);
    measure.interp = constant_error(direction);
    update = reference_update(measure.interp, longint'(amplitude), reference);
    measure.valid = 1'b1;
    @(negedge clk);
    measure.valid = 1'b0;
    repeat (7) @(negedge clk);

    reference = update.integrator;
    if (longint'(integrator_out) != reference) begin
      fail(
          $sformatf(
          "%s: integrator %0d after %0d, expected %0d", phase, integrator_out, integrator, reference
          ));
    end
    expected = 4 * SampleUnit + longint'(mu) + update.step;
    position = longint'(advance) * SampleUnit + longint'(mu_out);
    if (position != expected) begin
      fail($sformatf(
           "%s: tau moved %0d/65536 samples, expected %0d",
           phase,
           position - longint'(mu),
           expected - longint'(mu)
           ));
    end
    integrator = integrator_out;
  endtask

  // Drive the integrator into one limit, hold it there, then reverse the error
  task automatic run_saturation(input int direction);
    longint reference;
    longint limit;
    limit = (direction > 0) ? IntegratorMax : IntegratorMin;
    reference = limit - direction * (64'sd1 <<< 15);
    integrator = TimingIntegratorWidth'(reference);

    for (int symbol = 0; symbol < SaturationSymbols; symbol++) begin
      stream_symbol(direction, reference, "into the limit");
    end
    if (longint'(integrator_out) != limit) begin
      fail($sformatf("integrator held at %0d, expected the limit %0d", integrator_out, limit));
    end

    for (int symbol = 0; symbol < ReverseSymbols; symbol++) begin
      stream_symbol(-direction, reference, "reversed");
    end
    if (direction * (longint'(integrator_out) - limit) >= 0 ||
        direction * longint'(integrator_out) <= 0) begin
      fail($sformatf("integrator at %0d after the error reversed, limit %0d", integrator_out, limit
           ));
    end
  endtask

  initial begin
    longint expected;
    longint position;
    longint step;
    int tracked;
    failures = 0;
    cycle = 0;
    tracked = 0;
    rst_n = 1'b0;
    measure.valid = 1'b0;
    measure.interp = '0;
    uw_found = 1'b0;
    activity = '1;
    mu = '0;
    integrator = '0;
    amplitude = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // With all interpolants at zero the early-late error is zero, so only the integrator moves
    // tau, by integrator / 2^24 samples per symbol and at most half a sample. Every eighth case
    // instead adds an early-late error far above a small amplitude, in the direction of an
    // integrator beyond 3/8 sample, so the move must stop at exactly half a sample.
    for (int index = 0; index < Cases; index++) begin
      bit push;
      bit hold;
      @(negedge clk);
      push = (index % 8 == 3);
      uw_found = (index % 8 != 7);
      // Every other push comes with the decision activity below its gate, which holds the loop
      hold = push && (index % 16 == 11);
      activity = hold ? LockActivityWidth'(LockActivityGate - 1) : '1;
      mu = MuWidth'($urandom);
      measure.interp = '0;
      if (push) begin
        integrator = TimingIntegratorWidth'(6_400_000 + $urandom_range(1_900_000, 0));
        if ($urandom_range(1, 0) != 0) integrator = -integrator;
        amplitude = LevelWidth'(64);
        measure.interp[1].i = InterpWidth'(4000);
        measure.interp[0].i = InterpWidth'((integrator < 0) ? 4000 : -4000);
        measure.interp[2].i = InterpWidth'((integrator < 0) ? -4000 : 4000);
      end else begin
        integrator = TimingIntegratorWidth'(pick_integrator(index));
        amplitude  = LevelWidth'($urandom_range(16383, 2048));
      end
      measure.valid = 1'b1;
      @(negedge clk);
      measure.valid = 1'b0;
      repeat (7) @(negedge clk);

      step = uw_found ? round_step(longint'(integrator)) : 0;
      if (push && !hold) step = (integrator < 0) ? -CorrectionMax : CorrectionMax;
      if (step > CorrectionMax) step = CorrectionMax;
      if (step < -CorrectionMax) step = -CorrectionMax;
      expected = 4 * SampleUnit + longint'(mu) + step;
      position = longint'(advance) * SampleUnit + longint'(mu_out);
      if (position - expected > 1 || expected - position > 1) begin
        fail($sformatf(
             "integrator %0d, mu %0d, UW %0d: tau moved %0d/65536 samples, expected %0d",
             integrator,
             mu,
             uw_found,
             position - longint'(mu),
             expected - longint'(mu)
             ));
      end
      if ((!push || hold) && integrator_out != integrator) begin
        fail($sformatf("integrator %0d came back as %0d with no error", integrator, integrator_out
             ));
      end
      tracked += int'(uw_found);
    end

    $display("timing_loop: %0d cases, %0d tracking", Cases, tracked);

    // Saturation at both limits
    measure.interp = '0;
    run_saturation(1);
    run_saturation(-1);
    $display("timing_loop: saturation streams of %0d and %0d symbols at both limits",
             SaturationSymbols, ReverseSymbols);

    if (failures == 0) begin
      $display("PASS timing_loop unit");
    end else begin
      $display("FAIL timing_loop unit, %0d errors", failures);
    end
    $finish;
  end

endmodule
