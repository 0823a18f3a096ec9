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

  logic clk;
  logic rst_n;
  int failures;
  int cycle;

  logic [MuWidth-1:0] mu;
  logic signed [TimingIntegratorWidth-1:0] integrator;
  logic [LevelWidth-1:0] amplitude;
  logic uw_found;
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
      @(negedge clk);
      push = (index % 8 == 3);
      uw_found = (index % 8 != 7);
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

      step = uw_found ? (longint'(integrator) >>> (TimingIntegratorWidth - MuWidth)) : 0;
      if (push) step = (integrator < 0) ? -CorrectionMax : CorrectionMax;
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
      if (!push && integrator_out != integrator) begin
        fail($sformatf("integrator %0d came back as %0d with no error", integrator, integrator_out
             ));
      end
      tracked += int'(uw_found);
    end

    $display("timing_loop: %0d cases, %0d tracking", Cases, tracked);
    if (failures == 0) begin
      $display("PASS timing_loop unit");
    end else begin
      $display("FAIL timing_loop unit, %0d errors", failures);
    end
    $finish;
  end

endmodule
