// Unit testbench of the Reed-Solomon decoder

module tb_rs #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
);
  import sw_pkg::*;

  localparam int unsigned ChannelBits = $clog2(NumChannels);
  localparam int Burst = 0;
  localparam int Marker = 1;
  localparam int Abort = 2;
  localparam int PhaseReset = 0;
  localparam int PhaseRandom = 1;
  localparam int PhaseThroughput = 2;
  localparam int CyclesPerCodeword = 40;
  localparam int ThroughputSlack = 200;
  localparam int AbortFreeCycles = 20;
  localparam int StallLimit = 200000;

  class rs_item;
    int phase;
    int channel;
    int kind;
    int status;
    int slot;
    int t8;
    int kprime;
    int depth_m1;
    int rate;
    byte unsigned bytes[$];
  endclass

  class rs_expect;
    int phase;
    int channel;
    int status;
    int slot;
    int corrected[8];
    byte unsigned payload[$];
    int depth;
    int kprime;
  endclass

  // Clock, reset, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  sw_byte_if #(.NumChannels(NumChannels)) decoded ();
  sw_report_if #(.NumChannels(NumChannels)) report ();

  sw_rs_decoder #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .decoded(decoded.sink),
      .report (report.decoder)
  );

  // Stimulus and expectations
  rs_item items[$];
  rs_expect expects[$];
  rs_item pending[NumChannels][$];
  rs_expect expected[NumChannels][$];
  int errors = 0;
  int checked_reports = 0;
  int checked_words = 0;
  int checked_codewords = 0;
  int failed_codewords = 0;
  int corrected_bytes = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  task automatic load_vectors();
    string directory;
    int fd;
    int count;
    if (!$value$plusargs("vectors=%s", directory)) begin
      directory = ".";
    end

    fd = $fopen({directory, "/rs_items.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL rs: cannot open %s/rs_items.txt", directory);
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      rs_item item = new();
      int length;
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          item.phase,
          item.channel,
          item.kind,
          item.status,
          item.slot,
          item.t8,
          item.kprime,
          item.depth_m1,
          item.rate,
          length
      );
      if (count != 10) break;
      for (int b = 0; b < length; b++) begin
        int value;
        void'($fscanf(fd, "%h", value));
        item.bytes.push_back(byte'(value));
      end
      items.push_back(item);
    end
    $fclose(fd);

    fd = $fopen({directory, "/rs_expected.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL rs: cannot open %s/rs_expected.txt", directory);
      $finish;
    end
    foreach (items[n]) begin
      rs_expect expect_entry = new();
      int length;
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d",
          expect_entry.phase,
          expect_entry.channel,
          expect_entry.status,
          expect_entry.slot,
          expect_entry.corrected[0],
          expect_entry.corrected[1],
          expect_entry.corrected[2],
          expect_entry.corrected[3],
          expect_entry.corrected[4],
          expect_entry.corrected[5],
          expect_entry.corrected[6],
          expect_entry.corrected[7],
          length
      );
      if (count != 13) begin
        $display("FAIL rs: short expected file");
        $finish;
      end
      for (int b = 0; b < length; b++) begin
        int value;
        void'($fscanf(fd, "%h", value));
        expect_entry.payload.push_back(byte'(value));
      end
      expect_entry.depth  = items[n].depth_m1 + 1;
      expect_entry.kprime = items[n].kprime;
      expects.push_back(expect_entry);
    end
    $fclose(fd);
  endtask

  // Test state
  logic running = 1'b0;
  logic throughput_mode = 1'b0;
  int cycle = 0;
  int last_progress = 0;
  int outstanding[NumChannels];
  int in_progress[NumChannels];
  int byte_index[NumChannels];
  logic slot_busy[NumChannels];
  int abort_wait[NumChannels];
  rs_item current_item[NumChannels];
  int beat_channel;
  int last_byte_cycle = 0;
  int last_report_cycle = 0;
  int throughput_codewords = 0;

  function automatic void load_phase(int which);
    for (int c = 0; c < NumChannels; c++) begin
      pending[c].delete();
      expected[c].delete();
    end
    foreach (items[n]) begin
      if (items[n].phase == which) begin
        pending[items[n].channel].push_back(items[n]);
        expected[items[n].channel].push_back(expects[n]);
        if (which == PhaseThroughput) begin
          throughput_codewords += items[n].depth_m1 + 1;
        end
      end
    end
  endfunction

  function automatic void clear_state();
    for (int c = 0; c < NumChannels; c++) begin
      outstanding[c] = 0;
      in_progress[c] = 0;
      byte_index[c]  = 0;
      slot_busy[c]   = 1'b0;
      abort_wait[c]  = 0;
    end
  endfunction

  function automatic bit phase_done();
    for (int c = 0; c < NumChannels; c++) begin
      if (pending[c].size() != 0 || expected[c].size() != 0 || in_progress[c] != 0) return 0;
      if (slot_busy[c]) return 0;
    end
    return 1;
  endfunction

  // Whether channel c may present a beat now
  function automatic bit eligible(int c);
    if (in_progress[c] != 0) return 1;
    if (pending[c].size() == 0 || outstanding[c] >= 2) return 0;
    if (pending[c][0].kind == Marker) return 1;
    return decoded.slot_free[c] && !slot_busy[c];
  endfunction

  task automatic present_beat(int c);
    rs_item item;
    if (in_progress[c] == 0) begin
      current_item[c] = pending[c].pop_front();
      in_progress[c]  = 1;
      byte_index[c]   = 0;
      outstanding[c]++;
    end
    item = current_item[c];
    decoded.valid <= 1'b1;
    decoded.channel <= ChannelBits'(c);
    decoded.slot <= item.slot[0];
    decoded.header <= '{
        rate: rate_e'(item.rate),
        rs_code: rs_code_e'(item.t8),
        kprime: 8'(item.kprime),
        depth_m1: 3'(item.depth_m1),
        spare: 17'($urandom)
    };
    if (item.kind == Marker || byte_index[c] == item.bytes.size()) begin
      decoded.marker <= 1'b1;
      decoded.status <= status_e'(item.status);
      decoded.first  <= 1'b1;
      decoded.last   <= 1'b1;
      decoded.data   <= 8'($urandom);
    end else begin
      decoded.marker <= 1'b0;
      decoded.status <= status_e'($urandom_range(0, 3));
      decoded.first  <= (byte_index[c] == 0);
      decoded.last   <= (item.kind == Burst) && (byte_index[c] == item.bytes.size() - 1);
      decoded.data   <= item.bytes[byte_index[c]];
    end
    beat_channel = c;
  endtask

  // Beat accepted at this edge
  task automatic beat_done();
    int c = beat_channel;
    rs_item item = current_item[c];
    if (decoded.marker) begin
      in_progress[c] = 0;
      if (item.kind == Abort) begin
        abort_wait[c] = 1;
      end
    end else begin
      if (decoded.first) begin
        slot_busy[c] = 1'b1;
      end
      byte_index[c]++;
      if (item.kind == Burst && byte_index[c] == item.bytes.size()) begin
        in_progress[c]  = 0;
        last_byte_cycle = cycle;
      end
    end
  endtask

  // Byte source
  task automatic drive_bytes();
    if (!running) begin
      decoded.valid <= 1'b0;
    end else begin
      if (decoded.valid && decoded.ready) begin
        beat_done();
        last_progress = cycle;
      end
      if (!decoded.valid || decoded.ready) begin
        int choices[$];
        for (int c = 0; c < NumChannels; c++) begin
          if (eligible(c)) choices.push_back(c);
        end
        if (choices.size() != 0 && throughput_mode) begin
          // Round robin, so every burst of the phase ends within a few cycles of the others
          int pick = choices[0];
          foreach (choices[n]) begin
            if (choices[n] > beat_channel) begin
              pick = choices[n];
              break;
            end
          end
          present_beat(pick);
        end else if (choices.size() != 0 && (!rst_n || $urandom_range(0, 99) < 70)) begin
          present_beat(choices[$urandom_range(0, choices.size()-1)]);
        end else begin
          decoded.valid <= 1'b0;
        end
      end
    end
  endtask

  // Formatter model
  rs_expect read_jobs[$];
  rs_expect read_job;
  int read_codeword;
  int read_word;
  int reads_issued;
  int reads_needed;
  int data_seen;
  int inflight_codeword[$];
  int inflight_word[$];
  logic job_active = 1'b0;

  task automatic drive_formatter();
    report.release_valid <= 1'b0;
    if (!running) begin
      report.ready <= 1'b0;
      report.read_valid <= 1'b0;
      job_active = 1'b0;
      read_jobs.delete();
      inflight_codeword.delete();
      inflight_word.delete();
    end else begin
      // Reports
      if (report.valid && report.ready) begin
        check_report();
        last_progress = cycle;
      end
      report.ready <= throughput_mode || ($urandom_range(0, 99) < 60);

      // Slot words returned in request order
      if (report.data_valid) begin
        check_word();
      end

      // Slot word requests
      if (report.read_valid && report.read_ready) begin
        inflight_codeword.push_back(read_codeword);
        inflight_word.push_back(read_word);
        reads_issued++;
        read_word++;
        if (read_word * 8 >= read_job.kprime) begin
          read_word = 0;
          read_codeword++;
        end
      end
      if (!job_active && read_jobs.size() != 0) begin
        read_job = read_jobs.pop_front();
        job_active = 1'b1;
        read_codeword = 0;
        read_word = 0;
        reads_issued = 0;
        data_seen = 0;
        reads_needed = read_job.depth * ((read_job.kprime + 7) / 8);
      end
      if (report.read_valid && !report.read_ready) begin
        report.read_valid <= 1'b1;
      end else if (job_active && reads_issued < reads_needed && (throughput_mode || $urandom_range(
              0, 99
          ) < 75)) begin
        report.read_valid   <= 1'b1;
        report.read_channel <= ChannelBits'(read_job.channel);
        report.read_address <= {3'(read_codeword), 5'(read_word)};
      end else begin
        report.read_valid <= 1'b0;
      end
      if (job_active && reads_issued == reads_needed && data_seen == reads_needed &&
          !report.release_valid) begin
        report.release_valid   <= 1'b1;
        report.release_channel <= ChannelBits'(read_job.channel);
        job_active = 1'b0;
      end
    end
  endtask

  task automatic check_report();
    int c = int'(report.channel);
    rs_expect want;
    if (expected[c].size() == 0) begin
      fail($sformatf("unexpected report on channel %0d", c));
      return;
    end
    want = expected[c].pop_front();
    outstanding[c]--;
    checked_reports++;
    last_report_cycle = cycle;
    if (int'(report.status) != want.status) begin
      fail($sformatf("channel %0d status %0d, expected %0d", c, report.status, want.status));
    end
    if (int'(report.slot) != want.slot) begin
      fail($sformatf("channel %0d slot %0d, expected %0d", c, report.slot, want.slot));
    end
    for (int k = 0; k < 8; k++) begin
      if (int'(report.corrected[k]) != want.corrected[k]) begin
        fail($sformatf(
             "channel %0d codeword %0d corrected %0d, expected %0d",
             c,
             k,
             report.corrected[k],
             want.corrected[k]
             ));
      end
    end
    if (want.status == int'(StatusOk) || want.status == int'(StatusRsFail)) begin
      for (int k = 0; k < want.depth; k++) begin
        checked_codewords++;
        if (want.corrected[k] == 255) begin
          failed_codewords++;
        end else begin
          corrected_bytes += want.corrected[k];
        end
      end
      read_jobs.push_back(want);
    end
  endtask

  task automatic check_word();
    int codeword = inflight_codeword.pop_front();
    int word = inflight_word.pop_front();
    data_seen++;
    checked_words++;
    for (int b = 0; b < 8; b++) begin
      int position = 8 * word + b;
      if (position < read_job.kprime) begin
        byte unsigned want = read_job.payload[codeword*read_job.kprime+position];
        byte unsigned got = report.data[8*b+:8];
        if (got != want) begin
          fail($sformatf(
               "channel %0d codeword %0d byte %0d is %02x, expected %02x",
               read_job.channel,
               codeword,
               position,
               got,
               want
               ));
        end
      end
    end
  endtask

  // Slot ownership seen by the source
  task automatic check_ownership();
    if (running) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (abort_wait[c] != 0) begin
          if (decoded.slot_free[c]) begin
            abort_wait[c] = 0;
            slot_busy[c]  = 1'b0;
          end else if (++abort_wait[c] > AbortFreeCycles) begin
            fail($sformatf("slot of channel %0d not freed after an abort", c));
            abort_wait[c] = 0;
          end
        end else if (decoded.slot_free[c] != !slot_busy[c]) begin
          fail($sformatf(
               "slot_free[%0d] is %0d, expected %0d", c, decoded.slot_free[c], !slot_busy[c]));
        end
      end
      if (report.release_valid) begin
        slot_busy[int'(report.release_channel)] = 1'b0;
      end
    end
  endtask

  // One ordered pass per clock edge
  always @(posedge clk) begin
    check_ownership();
    drive_bytes();
    drive_formatter();
  end

  // Nothing is accepted or offered in reset, and a beat is taken in the first cycle after it
  logic was_in_reset = 1'b1;
  int   first_cycle_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (decoded.ready) fail("decoded.ready high in reset");
      if (report.valid) fail("report.valid high in reset");
      if (report.read_ready) fail("report.read_ready high in reset");
    end else if (was_in_reset) begin
      if (decoded.valid && decoded.ready) begin
        first_cycle_beats++;
      end else begin
        fail("no beat taken in the first cycle after reset");
      end
    end
    was_in_reset <= !rst_n;
  end

  // Sequence
  initial begin
    int reset_after;
    load_vectors();
    clear_state();
    decoded.valid = 1'b0;
    report.ready = 1'b0;
    report.read_valid = 1'b0;
    report.release_valid = 1'b0;

    // Traffic cut by a reset. Each phase presents its first beat while reset is still low, so
    // the beat is taken in the first cycle after reset.
    repeat (3) @(posedge clk);
    load_phase(PhaseReset);
    running <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_after = $urandom_range(300, 3000);
    repeat (reset_after) @(posedge clk);
    rst_n   <= 1'b0;
    running <= 1'b0;
    repeat (3) @(posedge clk);

    // Random traffic
    clear_state();
    load_phase(PhaseRandom);
    running <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    last_progress = cycle;
    wait_phase();

    // Throughput
    load_phase(PhaseThroughput);
    throughput_mode <= 1'b1;
    wait_phase();
    if (last_report_cycle - last_byte_cycle >
        CyclesPerCodeword * throughput_codewords + ThroughputSlack) begin
      fail($sformatf(
           "%0d codewords took %0d cycles after the last byte",
           throughput_codewords,
           last_report_cycle - last_byte_cycle
           ));
    end

    if (first_cycle_beats != 2) begin
      fail($sformatf("%0d of 2 resets were followed by a beat", first_cycle_beats));
    end

    if (errors == 0) begin
      $display("PASS rs: %0d reports, %0d codewords (%0d failed, %0d bytes corrected), %0d words",
               checked_reports, checked_codewords, failed_codewords, corrected_bytes,
               checked_words);
      $display("rs throughput: %0d codewords in %0d cycles after the last byte",
               throughput_codewords, last_report_cycle - last_byte_cycle);
    end else begin
      $display("FAIL rs: %0d errors", errors);
    end
    $finish;
  end

  task automatic wait_phase();
    do begin
      @(posedge clk);
      if (cycle - last_progress > StallLimit) begin
        fail("no progress");
        $display("FAIL rs: stalled with %0d errors", errors);
        $finish;
      end
    end while (!phase_done() || job_active || read_jobs.size() != 0);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

endmodule
