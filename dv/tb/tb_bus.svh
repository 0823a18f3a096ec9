// Pin-level agents

class tb_log;

  static int errors;
  static int max_errors = 20;
  static longint last_progress;

  // Cycles count from time zero with a period of 10. A negedge and the posedge after it
  // share one cycle number, so values driven at a negedge are stamped with the cycle that
  // samples them.
  static function longint cycle();
    return longint'($time / 10);
  endfunction

  static function void error(string message);
    errors++;
    if (errors <= max_errors) $display("ERROR @%0d: %s", cycle(), message);
  endfunction

  static function void note(string message);
    $display("NOTE  @%0d: %s", cycle(), message);
  endfunction

  static function void progress();
    last_progress = cycle();
  endfunction

endclass

class tb_sample_driver;

  virtual tb_dut_if vif;
  int channels;
  bit [31:0] queue[32][$];
  longint queued[32];
  longint accepted[32];
  longint next_due[32];
  tb_burst watch[32][$];
  int min_gap = 24;
  int max_gap = 48;
  int pointer;
  int pending_channel = -1;

  function new(virtual tb_dut_if vif, int channels);
    this.vif = vif;
    this.channels = channels;
  endfunction

  function void push(int channel, const ref bit [31:0] words[$]);
    foreach (words[n]) queue[channel].push_back(words[n]);
    queued[channel] += words.size();
  endfunction

  function bit idle();
    for (int c = 0; c < 32; c++) if (queue[c].size() != 0) return 0;
    return pending_channel < 0;
  endfunction

  // Called during reset. A sample held on the bus is accepted as sample 0 after reset.
  function void flush();
    for (int c = 0; c < 32; c++) begin
      queue[c].delete();
      watch[c].delete();
      accepted[c] = 0;
      queued[c] = (pending_channel == c) ? 1 : 0;
      next_due[c] = 0;
    end
  endfunction

  function void accept(int channel);
    longint index = accepted[channel];
    accepted[channel]++;
    while (watch[channel].size() != 0 && watch[channel][0].last_sample_index <= index) begin
      if (watch[channel][0].last_sample_index == index) watch[channel][0].last_sample_cycle = tb_log::cycle();
      void'(watch[channel].pop_front());
    end
    tb_log::progress();
  endfunction

  task run();
    int channel;
    longint earliest;
    vif.s_tvalid = 0;
    vif.s_tdata = '0;
    vif.s_tuser = '0;
    forever begin
      @(negedge vif.clk);
      if (pending_channel < 0) begin
        vif.s_tvalid = 0;
        earliest = -1;
        for (int step = 0; step < 32; step++) begin
          channel = (pointer + step) % 32;
          if (queue[channel].size() == 0) continue;
          if (next_due[channel] <= tb_log::cycle()) begin
            vif.s_tvalid = 1;
            vif.s_tdata = queue[channel].pop_front();
            vif.s_tuser = 5'(channel);
            pending_channel = channel;
            next_due[channel] = tb_log::cycle() + $urandom_range(max_gap, min_gap);
            pointer = (channel + 1) % 32;
            break;
          end
          if (earliest < 0 || next_due[channel] < earliest) earliest = next_due[channel];
        end

        // Sleep until the next sample is due
        if (pending_channel < 0) begin
          if (earliest > tb_log::cycle() + 1) #(10 * (earliest - tb_log::cycle() - 1));
          continue;
        end
      end

      @(posedge vif.clk);
      if (vif.rst_n && vif.s_tvalid && vif.s_tready) begin
        accept(pending_channel);
        pending_channel = -1;
      end
    end
  endtask

endclass

class tb_register_bfm;

  virtual tb_dut_if vif;
  int timeout = 2000;

  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegBuild = 16'h0004;
  localparam bit [15:0] RegIrqStatus = 16'h000C;
  localparam bit [15:0] RegIrqEnable = 16'h0010;
  localparam bit [15:0] RegPpsCount = 16'h0014;
  localparam bit [15:0] RegStrayCount = 16'h0018;
  localparam bit [15:0] ChCfg = 16'h00;
  localparam bit [15:0] ChSymRate = 16'h04;
  localparam bit [15:0] ChThreshold = 16'h08;
  localparam bit [15:0] ChStatus = 16'h0C;
  localparam bit [15:0] ChWinOpenLo = 16'h10;
  localparam bit [15:0] ChWinOpenHi = 16'h14;
  localparam bit [15:0] ChWinLen = 16'h18;
  localparam bit [15:0] ChWinCmd = 16'h1C;
  localparam bit [15:0] ChSampleCountLo = 16'h20;
  localparam bit [15:0] ChSampleCountHi = 16'h24;
  localparam bit [15:0] ChPpsLatchLo = 16'h28;
  localparam bit [15:0] ChPpsLatchHi = 16'h2C;
  localparam bit [15:0] ChOk = 16'h30;
  localparam bit [15:0] ChRsFail = 16'h34;
  localparam bit [15:0] ChHdrFail = 16'h38;
  localparam bit [15:0] ChTruncated = 16'h3C;
  localparam bit [15:0] ChUwMiss = 16'h40;
  localparam bit [15:0] ChPeakFail = 16'h44;
  localparam bit [15:0] ChDropped = 16'h48;
  localparam bit [15:0] ChWinDiscard = 16'h4C;
  localparam bit [15:0] ChDetect = 16'h50;
  localparam longint FreeRun = -1;

  function new(virtual tb_dut_if vif);
    this.vif = vif;
  endfunction

  static function bit [15:0] channel_address(int channel, bit [15:0] offset);
    return 16'h1000 + 16'(channel * 'h80) + offset;
  endfunction

  task idle_pins();
    vif.awvalid = 0;
    vif.awaddr = '0;
    vif.awprot = '0;
    vif.wvalid = 0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.araddr = '0;
    vif.arprot = '0;
    vif.rready = 0;
  endtask

  // Drives from the current negedge, so a call placed at the negedge where reset is released
  // lands its request in the first cycle after reset.
  task write(bit [15:0] address, bit [31:0] data, output bit [1:0] response);
    bit address_done = 0;
    bit data_done = 0;
    int cycles = 0;
    vif.awvalid = 1;
    vif.awaddr = address;
    vif.awprot = 3'($urandom_range(7, 0));
    vif.wvalid = 1;
    vif.wdata = data;
    vif.wstrb = 4'hF;
    vif.bready = 1;
    response = 2'b11;
    forever begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) address_done = 1;
      if (vif.wvalid && vif.wready) data_done = 1;
      if (vif.bvalid && vif.bready) begin
        response = vif.bresp;
        if (!(address_done && data_done)) tb_log::error($sformatf("write response before address and data at 0x%04h", address));
        break;
      end
      if (++cycles > timeout) begin
        tb_log::error($sformatf("register write to 0x%04h timed out", address));
        break;
      end
      @(negedge vif.clk);
      if (address_done) vif.awvalid = 0;
      if (data_done) vif.wvalid = 0;
    end
    @(negedge vif.clk);
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.bready = 0;
  endtask

  task read(bit [15:0] address, output bit [31:0] data, output bit [1:0] response);
    bit address_done = 0;
    int cycles = 0;
    vif.arvalid = 1;
    vif.araddr = address;
    vif.arprot = 3'($urandom_range(7, 0));
    vif.rready = 1;
    response = 2'b11;
    data = '0;
    forever begin
      @(posedge vif.clk);
      if (vif.arvalid && vif.arready) address_done = 1;
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        response = vif.rresp;
        if (!address_done) tb_log::error($sformatf("read data before address at 0x%04h", address));
        break;
      end
      if (++cycles > timeout) begin
        tb_log::error($sformatf("register read of 0x%04h timed out", address));
        break;
      end
      @(negedge vif.clk);
      if (address_done) vif.arvalid = 0;
    end
    @(negedge vif.clk);
    vif.arvalid = 0;
    vif.rready = 0;
  endtask

  task write_ok(bit [15:0] address, bit [31:0] data);
    bit [1:0] response;
    write(address, data, response);
    if (response != 2'b00) tb_log::error($sformatf("write to 0x%04h answered %0d", address, response));
  endtask

  task read_ok(bit [15:0] address, output bit [31:0] data);
    bit [1:0] response;
    read(address, data, response);
    if (response != 2'b00) tb_log::error($sformatf("read of 0x%04h answered %0d", address, response));
  endtask

  task read_channel(int channel, bit [15:0] offset, output bit [31:0] data);
    read_ok(channel_address(channel, offset), data);
  endtask

  task read_count(int channel, bit [15:0] low, output longint value);
    bit [31:0] word_low;
    bit [31:0] word_high;
    read_channel(channel, low, word_low);
    read_channel(channel, low + 16'h4, word_high);
    value = {word_high[15:0], word_low};
  endtask

  // Firmware calls

  task sw_threshold(int channel, int unsigned threshold);
    write_ok(channel_address(channel, ChThreshold), threshold);
  endtask

  task sw_chan_cfg(int channel, int unsigned sym_rate, int uw, real acq_range, bit enable = 1);
    int fft_bins = int'(acq_range * 128.0);
    write_ok(channel_address(channel, ChSymRate), sym_rate);
    write_ok(channel_address(channel, ChCfg), {18'd0, 6'(fft_bins), 2'd0, 2'(uw), 3'd0, enable});
  endtask

  task sw_window(int channel, longint open_at, int unsigned len_sym = 0);
    if (open_at == FreeRun) begin
      write_ok(channel_address(channel, ChWinOpenHi), 32'h8000_0000);
    end else begin
      write_ok(channel_address(channel, ChWinOpenLo), open_at[31:0]);
      write_ok(channel_address(channel, ChWinOpenHi), {16'd0, open_at[47:32]});
      write_ok(channel_address(channel, ChWinLen), len_sym);
    end
    write_ok(channel_address(channel, ChWinCmd), 32'h1);
  endtask

  task sw_pps_latch(int channels, output longint sample_count[]);
    sample_count = new[channels];
    foreach (sample_count[c]) read_count(c, ChPpsLatchLo, sample_count[c]);
  endtask

endclass

class tb_report;

  bit [63:0] beat[4];
  int unsigned bytes[$];
  bit [7:0] last_keep;
  longint first_valid_cycle;

  function int channel();
    return beat[0][4:0];
  endfunction
  function int status();
    return beat[0][9:8];
  endfunction
  function int rotation();
    return beat[0][11:10];
  endfunction
  function int rate();
    return beat[0][14:12];
  endfunction
  function int rs_code();
    return beat[0][15];
  endfunction
  function int depth();
    return beat[0][19:16];
  endfunction
  function int kprime();
    return beat[0][27:20];
  endfunction
  function int spare();
    return beat[0][44:28];
  endfunction
  function int byte_count();
    return beat[0][63:48];
  endfunction
  function longint toa();
    return beat[1][51:0];
  endfunction
  function int freq_hz();
    return int'(beat[2][31:0]);
  endfunction
  function int esn0_qdb();
    return int'(signed'(beat[2][47:32]));
  endfunction
  function int corrected(int c);
    return beat[3][8*c+:8];
  endfunction

  function string describe();
    return $sformatf("ch %0d status %0d rot %0d rate %0d rs %0d I %0d k' %0d bytes %0d toa %0d freq %0d esn0 %0d",
                     channel(), status(), rotation(), rate(), rs_code(), depth(), kprime(), byte_count(),
                     toa(), freq_hz(), esn0_qdb());
  endfunction

endclass

typedef class tb_scoreboard;

class tb_report_monitor;

  virtual tb_dut_if vif;
  tb_scoreboard scoreboard;
  int ready_percent = 100;
  int stall_chance = 0;
  int stall_cycles = 0;
  int beats_seen;

  function new(virtual tb_dut_if vif);
    this.vif = vif;
  endfunction

  task drive_ready();
    vif.m_tready = 0;
    forever begin
      @(negedge vif.clk);
      if (ready_percent >= 100 && stall_chance == 0) begin
        vif.m_tready = 1;
        #990;
        continue;
      end
      if (stall_chance > 0 && $urandom_range(999, 0) < stall_chance) begin
        vif.m_tready = 0;
        repeat (stall_cycles) @(negedge vif.clk);
      end
      vif.m_tready = ($urandom_range(99, 0) < ready_percent);
    end
  endtask

  task run();
    tb_report report = null;
    int index = 0;
    int expected_beats = 0;
    longint first_valid = -1;
    forever begin
      @(posedge vif.clk iff (vif.m_tvalid || !vif.rst_n));
      if (!vif.rst_n) begin
        report = null;
        index = 0;
        first_valid = -1;
        continue;
      end
      if (vif.m_tvalid && first_valid < 0) first_valid = tb_log::cycle();
      if (!(vif.m_tvalid && vif.m_tready)) continue;
      tb_log::progress();
      beats_seen++;
      if (report == null) begin
        report = new();
        report.first_valid_cycle = first_valid;
        index = 0;
      end

      // Report beats
      if (index < 4) begin
        if (!vif.m_tuser) tb_log::error($sformatf("report beat %0d has tuser low", index));
        if (vif.m_tkeep != 8'hFF) tb_log::error($sformatf("report beat %0d has tkeep %02h", index, vif.m_tkeep));
        report.beat[index] = vif.m_tdata;
        if (index == 0) expected_beats = 4 + (int'(vif.m_tdata[63:48]) + 7) / 8;
      end else begin
        if (vif.m_tuser) tb_log::error($sformatf("payload beat %0d has tuser high", index));
        for (int b = 0; b < 8; b++) begin
          if (vif.m_tkeep[b]) report.bytes.push_back(vif.m_tdata[8*b+:8]);
        end
        report.last_keep = vif.m_tkeep;
        if (!vif.m_tlast && vif.m_tkeep != 8'hFF) tb_log::error($sformatf("payload beat %0d has tkeep %02h before the end", index, vif.m_tkeep));
      end
      index++;

      // End of burst
      if (vif.m_tlast || index == expected_beats) begin
        if (!vif.m_tlast || index != expected_beats) begin
          tb_log::error($sformatf("tlast on beat %0d of %0d (byte count %0d)", index, expected_beats,
                                  report.beat[0][63:48]));
        end
        if (!vif.m_tlast) continue;
        scoreboard.check(report);
        report = null;
        first_valid = -1;
      end
    end
  endtask

endclass
