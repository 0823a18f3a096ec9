// FFT and peak-search testbench for the acquisition unit

module tb_acq #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
);

  import sw_pkg::*;
  import sw_acq_pkg::*;

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam int unsigned BufferAddrWidth = ChannelIndexWidth + BinWidth;
  localparam int unsigned MaxCases = 256;
  localparam int unsigned FrameSpacingLimit = 200;
  localparam int unsigned ResultTimeout = 4000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 64'd4_000_000;
  longint unsigned watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WatchdogCycles) begin
      $display("FAIL acq: watchdog, no verdict after %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  // Input buffer, written by the testbench
  logic buffer_write;
  logic [BufferAddrWidth-1:0] buffer_write_address;
  fft_input_t buffer_wdata;
  logic buffer_read;
  logic [BufferAddrWidth-1:0] buffer_read_address;
  fft_input_t buffer_rdata;

  sw_ram_1r1w #(
      .Depth(NumChannels * FftPoints),
      .Width(FftInputBits)
  ) u_buffer (
      .clk_i          (clk),
      .read_i         (buffer_read),
      .read_address_i (buffer_read_address),
      .rdata_o        (buffer_rdata),
      .write_i        (buffer_write),
      .write_address_i(buffer_write_address),
      .wdata_i        (buffer_wdata)
  );

  logic request_valid;
  logic request_ready;
  logic [ChannelIndexWidth-1:0] request_channel;
  logic [AcqRangeWidth-1:0] request_range;
  logic busy;
  logic result_valid;
  logic [ChannelIndexWidth-1:0] result_channel;
  logic result_pass;
  logic signed [FreqWidth-1:0] result_freq;

  sw_acq_spectrum #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .request_valid_i  (request_valid),
      .request_ready_o  (request_ready),
      .request_channel_i(request_channel),
      .request_range_i  (request_range),
      .buffer_read_o    (buffer_read),
      .buffer_address_o (buffer_read_address),
      .buffer_rdata_i   (buffer_rdata),
      .busy_o           (busy),
      .result_valid_o   (result_valid),
      .result_channel_o (result_channel),
      .result_pass_o    (result_pass),
      .result_freq_o    (result_freq)
  );

  // Whole-unit scenarios
  logic scenario_start;
  logic scenario_done;
  int   scenario_errors;

  tb_acq_scenario #(
      .NumChannels(NumChannels)
  ) u_scenario (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (scenario_start),
      .done       (scenario_done),
      .error_count(scenario_errors)
  );

  // Vectors
  int case_count;
  int case_range[MaxCases];
  int case_check_peak[MaxCases];
  int case_peak[MaxCases];
  int case_check_pass[MaxCases];
  int case_pass[MaxCases];
  int case_check_freq[MaxCases];
  int case_freq[MaxCases];
  int case_freq_tolerance[MaxCases];
  int case_bin_tolerance[MaxCases];
  int case_input_i[MaxCases][FftPoints];
  int case_input_q[MaxCases][FftPoints];
  int case_bin_re[MaxCases][FftPoints];
  int case_bin_im[MaxCases][FftPoints];

  int errors;
  int checked_bins;
  int worst_bin_error;
  int worst_spacing;
  int results_seen;
  longint cycle;

  task automatic load_vectors();
    string path;
    int file;
    int count;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = ".";
    end
    file = $fopen({path, "/vectors.txt"}, "r");
    if (file == 0) begin
      $display("FAIL acq: cannot open %s/vectors.txt", path);
      $finish;
    end
    count = $fscanf(file, "%d", case_count);
    for (int index = 0; index < case_count; index++) begin
      count = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d",
          case_range[index],
          case_check_peak[index],
          case_peak[index],
          case_check_pass[index],
          case_pass[index],
          case_check_freq[index],
          case_freq[index],
          case_freq_tolerance[index],
          case_bin_tolerance[index]
      );
      for (int n = 0; n < FftPoints; n++) begin
        count = $fscanf(file, "%d %d", case_input_i[index][n], case_input_q[index][n]);
      end
      for (int n = 0; n < FftPoints; n++) begin
        count = $fscanf(file, "%d %d", case_bin_re[index][n], case_bin_im[index][n]);
      end
    end
    $fclose(file);
  endtask

  // Frame and result order follows the requests
  int frame_cases[$];
  int result_cases[$];
  int frame_case;
  longint last_result_cycle;
  bit spacing_armed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (rst_n && dut.fft_valid) begin
      int error_re;
      int error_im;
      if (dut.fft_position == 0) begin
        if (frame_cases.size() == 0) begin
          $display("ERROR: FFT frame without a request");
          errors++;
          frame_case = -1;
        end else begin
          frame_case = frame_cases.pop_front();
        end
      end
      if (frame_case >= 0) begin
        error_re = int'(dut.fft_re) - case_bin_re[frame_case][dut.fft_bin];
        error_im = int'(dut.fft_im) - case_bin_im[frame_case][dut.fft_bin];
        if (error_re < 0) error_re = -error_re;
        if (error_im < 0) error_im = -error_im;
        if (error_re > worst_bin_error) worst_bin_error = error_re;
        if (error_im > worst_bin_error) worst_bin_error = error_im;
        checked_bins++;
        if (error_re > case_bin_tolerance[frame_case] || error_im > case_bin_tolerance[frame_case])
        begin
          $display("ERROR: case %0d bin %0d got %0d %0d expected %0d %0d", frame_case, dut.fft_bin,
                   dut.fft_re, dut.fft_im, case_bin_re[frame_case][dut.fft_bin],
                   case_bin_im[frame_case][dut.fft_bin]);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      int index;
      int expected_k;
      int got_k;
      int freq_error;
      results_seen++;
      if (spacing_armed && int'(cycle - last_result_cycle) > worst_spacing) begin
        worst_spacing = int'(cycle - last_result_cycle);
      end
      last_result_cycle = cycle;
      spacing_armed = 1'b1;
      if (result_cases.size() == 0) begin
        $display("ERROR: result without a request");
        errors++;
      end else begin
        index = result_cases.pop_front();
        if (result_channel != ChannelIndexWidth'(index % NumChannels)) begin
          $display("ERROR: case %0d result on channel %0d", index, result_channel);
          errors++;
        end
        if (case_check_pass[index] != 0 && int'(result_pass) != case_pass[index]) begin
          $display("ERROR: case %0d peak test %0d expected %0d", index, result_pass,
                   case_pass[index]);
          errors++;
        end
        freq_error = int'(result_freq) - case_freq[index];
        if (freq_error < 0) freq_error = -freq_error;
        if (case_check_peak[index] != 0) begin
          expected_k = case_peak[index];
          got_k = (int'(result_freq) + 65536) >>> 17;
          if (freq_error > case_freq_tolerance[index]) begin
            $display("ERROR: case %0d frequency %0d expected %0d (peak %0d, near bin %0d)", index,
                     result_freq, case_freq[index], expected_k, got_k);
            errors++;
          end
        end
      end
    end
  end

  task automatic run_batch(input int first, input int count);
    for (int channel = 0; channel < count; channel++) begin
      for (int n = 0; n < FftPoints; n++) begin
        @(negedge clk);
        buffer_write = 1'b1;
        buffer_write_address = BufferAddrWidth'(channel * FftPoints + n);
        buffer_wdata.i = FftInWidth'(case_input_i[first+channel][n]);
        buffer_wdata.q = FftInWidth'(case_input_q[first+channel][n]);
      end
    end
    @(negedge clk);
    buffer_write = 1'b0;
    for (int channel = 0; channel < count; channel++) begin
      request_valid   = 1'b1;
      request_channel = ChannelIndexWidth'(channel);
      request_range   = AcqRangeWidth'(case_range[first+channel]);
      @(posedge clk);
      while (!request_ready) @(posedge clk);
      frame_cases.push_back(first + channel);
      result_cases.push_back(first + channel);
      @(negedge clk);
      request_valid = 1'b0;
    end
  endtask

  task automatic wait_results();
    int waited = 0;
    while (result_cases.size() != 0 && waited < ResultTimeout * NumChannels) begin
      @(posedge clk);
      waited++;
    end
    if (result_cases.size() != 0) begin
      $display("ERROR: %0d results missing", result_cases.size());
      errors++;
      result_cases.delete();
      frame_cases.delete();
    end
    spacing_armed = 1'b0;
  endtask

  initial begin
    int first;
    int count;
    int main_bins;
    int reset_bins;
    errors = 0;
    checked_bins = 0;
    worst_bin_error = 0;
    worst_spacing = 0;
    results_seen = 0;
    cycle = 0;
    frame_case = -1;
    spacing_armed = 1'b0;
    scenario_start = 1'b0;
    buffer_write = 1'b0;
    request_valid = 1'b0;
    request_channel = '0;
    request_range = '0;
    rst_n = 1'b0;
    load_vectors();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Batches of back-to-back requests
    first = 0;
    while (first < case_count) begin
      count = case_count - first;
      if (count > int'(NumChannels)) count = NumChannels;
      run_batch(first, count);
      wait_results();
      first += count;
    end

    // Reset with frames in flight, then the same batch again
    count = (case_count < 4) ? case_count : 4;
    main_bins = checked_bins;
    run_batch(0, count);
    repeat (50) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    frame_cases.delete();
    result_cases.delete();
    spacing_armed = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2 * FrameSpacingLimit) @(posedge clk);
    if (busy) begin
      $display("ERROR: spectrum engine busy after reset");
      errors++;
    end
    reset_bins = checked_bins;
    run_batch(0, count);
    wait_results();

    if (main_bins != case_count * FftPoints || checked_bins - reset_bins != count * FftPoints) begin
      $display("ERROR: checked %0d and %0d bins, expected %0d and %0d", main_bins,
               checked_bins - reset_bins, case_count * FftPoints, count * FftPoints);
      errors++;
    end
    if (worst_spacing > int'(FrameSpacingLimit)) begin
      $display("ERROR: results %0d cycles apart", worst_spacing);
      errors++;
    end
    scenario_start = 1'b1;
    wait (scenario_done);
    errors += scenario_errors;

    if (errors == 0) begin
      $display(
          "PASS acq: %0d frames, %0d results, worst bin error %0d LSB, result spacing %0d cycles",
          checked_bins / FftPoints, results_seen, worst_bin_error, worst_spacing);
    end else begin
      $display("FAIL acq: %0d errors", errors);
    end
    $finish;
  end

endmodule
