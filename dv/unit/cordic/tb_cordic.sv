// CORDIC unit testbench: random interpolants against NumPy's exact rotation

module tb_cordic #(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
);
  import sw_demod_pkg::*;

  // Rounding to nearest leaves no bias, rounding down would leave -0.5 LSB
  localparam real BiasLimit = 0.1;
  // Truncation in the iterations adds up to about 1.5 LSB, and the last residual angle,
  // atan(2^-13) plus the table's rounding, up to 1.7e-4 of the magnitude
  localparam real ErrorFloor = 2.0;
  localparam real ErrorSlope = 1.7e-4;

  typedef struct {
    int  i;
    int  q;
    int  phase;
    real expected_i;
    real expected_q;
  } vector_t;

  logic clk;
  logic rst_n;
  int failures;
  int cycle;

  vector_t vectors[$];
  vector_t pending[$];
  real error_sum_i;
  real error_sum_q;
  real worst_error;
  int compared;

  sw_demod_interp_if interp ();
  sw_demod_rotated_if rotated ();

  sw_cordic u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .interp (interp.sink),
      .rotated(rotated.source)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Cycle watchdog
  localparam int WatchdogCycles = 1_000_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      $display("FAIL cordic: watchdog, no verdict after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  function automatic void fail(input string message);
    failures++;
    if (failures < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic load_vectors();
    string directory;
    int handle;
    int count;
    vector_t vector;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    handle = $fopen({directory, "/vectors.txt"}, "r");
    if (handle == 0) $fatal(1, "no vectors.txt in %s", directory);
    void'($fscanf(handle, "%d", count));
    for (int index = 0; index < count; index++) begin
      void'($fscanf(
          handle,
          "%d %d %d %f %f",
          vector.i,
          vector.q,
          vector.phase,
          vector.expected_i,
          vector.expected_q
      ));
      vectors.push_back(vector);
    end
    $fclose(handle);
  endtask

  // Output monitor, in input order
  always @(posedge clk) begin
    if (rst_n && rotated.valid) begin
      if (pending.size() == 0) begin
        fail("output without input");
      end else begin
        vector_t vector;
        real error_i;
        real error_q;
        real limit;
        vector  = pending.pop_front();
        error_i = real'(rotated.value.i) - vector.expected_i;
        error_q = real'(rotated.value.q) - vector.expected_q;
        limit   = ErrorFloor + ErrorSlope * $sqrt(vector.expected_i ** 2 + vector.expected_q ** 2);
        if (rotated.index != 3'(compared))
          fail($sformatf("vector %0d index %0d", compared, rotated.index));
        if (magnitude(error_i) > limit || magnitude(error_q) > limit) begin
          fail($sformatf(
               "vector %0d (%0d, %0d) phase %0d gave (%0d, %0d), expected (%.2f, %.2f)",
               compared,
               vector.i,
               vector.q,
               vector.phase,
               rotated.value.i,
               rotated.value.q,
               vector.expected_i,
               vector.expected_q
               ));
        end
        if (magnitude(error_i) > worst_error) worst_error = magnitude(error_i);
        if (magnitude(error_q) > worst_error) worst_error = magnitude(error_q);
        error_sum_i += error_i;
        error_sum_q += error_q;
        compared++;
      end
    end
  end

  initial begin
    real bias_i;
    real bias_q;
    int  sent;
    failures = 0;
    cycle = 0;
    compared = 0;
    error_sum_i = 0.0;
    error_sum_q = 0.0;
    worst_error = 0.0;
    rst_n = 1'b0;
    interp.valid = 1'b0;
    // Rotation mode only, the vectoring items are checked by the demodulator test
    interp.vector = 1'b0;
    load_vectors();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Nothing may come out before the first input
    repeat (30) begin
      @(negedge clk);
      if (rotated.valid) fail("output after reset without input");
    end

    // Random gaps between inputs
    sent = 0;
    while (sent < vectors.size()) begin
      @(negedge clk);
      interp.valid = ($urandom_range(99, 0) < 70);
      interp.i = FarrowWidth'(vectors[sent].i);
      interp.q = FarrowWidth'(vectors[sent].q);
      interp.phase = CordicPhaseWidth'(vectors[sent].phase);
      interp.index = 3'(sent);
      if (interp.valid) begin
        pending.push_back(vectors[sent]);
        sent++;
      end
    end
    @(negedge clk);
    interp.valid = 1'b0;
    repeat (40) @(negedge clk);

    if (compared != vectors.size())
      fail($sformatf("%0d outputs for %0d inputs", compared, vectors.size()));
    bias_i = error_sum_i / compared;
    bias_q = error_sum_q / compared;
    $display("cordic: %0d vectors, bias %.4f %.4f LSB, worst error %.3f LSB", compared, bias_i,
             bias_q, worst_error);
    if (magnitude(bias_i) > BiasLimit || magnitude(bias_q) > BiasLimit) begin
      fail($sformatf("output bias %.4f %.4f LSB", bias_i, bias_q));
    end
    if (failures == 0) begin
      $display("PASS cordic unit");
    end else begin
      $display("FAIL cordic unit, %0d errors", failures);
    end
    $finish;
  end

endmodule
