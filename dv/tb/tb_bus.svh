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

  // The key names the check and the burst or channel it failed on, and known_issues.txt lists
  // keys. Without one, the whole message is the key.
  static function void error(string message, string key = "");
    errors++;
    if (errors > max_errors) return;
    if (key == "") $display("ERROR @%0d: %s", cycle(), message);
    else $display("ERROR @%0d [%s]: %s", cycle(), key, message);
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

// Firmware layer in C, which builds each call's accesses from the register header

import "DPI-C" function chandle tb_fw_batch();
import "DPI-C" function int tb_fw_count(input chandle batch);
import "DPI-C" function void tb_fw_access(input chandle batch, input int index, output bit [31:0] address,
                                          output bit [31:0] data, output bit write);
import "DPI-C" function void tb_fw_store(input chandle batch, input int index, input bit [31:0] data);
import "DPI-C" function string tb_fw_reg_name(input int index);
import "DPI-C" function void tb_fw_reg(input int index, output bit [31:0] offset, output bit per_channel,
                                       output int access, output bit [31:0] reset, output bit [31:0] reset_mask,
                                       output bit [31:0] writable);

import "DPI-C" function int unsigned sw_reg_count();
import "DPI-C" function int sw_reg_find(input string name);
import "DPI-C" function int unsigned sw_reg_address(input int unsigned ch, input int unsigned offset);
import "DPI-C" function int unsigned sw_build_channels(input int unsigned build);
import "DPI-C" function int unsigned sw_build_depth(input int unsigned build);
import "DPI-C" function int unsigned sw_build_version(input int unsigned build);
import "DPI-C" function longint unsigned sw_value48(input chandle batch, input int unsigned index);

import "DPI-C" sw_chan_cfg = function int fw_chan_cfg(input chandle batch, input int unsigned ch,
                                                      input int unsigned sym_rate, input int unsigned uw,
                                                      input real acq_range, input int unsigned enable);
import "DPI-C" sw_threshold = function int fw_threshold(input chandle batch, input int unsigned ch,
                                                        input int unsigned threshold);
import "DPI-C" sw_window = function int fw_window(input chandle batch, input int unsigned ch,
                                                  input longint unsigned open_at, input int unsigned len_sym);
import "DPI-C" sw_window_cancel = function int fw_window_cancel(input chandle batch, input int unsigned ch);
import "DPI-C" sw_irq_enable = function int fw_irq_enable(input chandle batch, input int unsigned mask);
import "DPI-C" sw_irq_clear = function int fw_irq_clear(input chandle batch, input int unsigned mask);
import "DPI-C" sw_pps_latch = function int fw_pps_latch(input chandle batch, input int unsigned channels);
import "DPI-C" sw_read48 = function int fw_read48(input chandle batch, input int unsigned ch,
                                                 input int unsigned low_offset);

typedef enum int {
  AccessRo = 0,
  AccessRw = 1,
  AccessW1c = 2,
  AccessWo = 3
} register_access_e;

class tb_register_info;

  string name;
  bit [15:0] offset;
  bit per_channel;
  register_access_e access;
  bit [31:0] reset;
  bit [31:0] reset_mask;
  bit [31:0] writable;

  function new(int index);
    bit [31:0] header_offset;
    int header_access;
    name = tb_fw_reg_name(index);
    tb_fw_reg(index, header_offset, per_channel, header_access, reset, reset_mask, writable);
    offset = 16'(header_offset);
    access = register_access_e'(header_access);
  endfunction

endclass

class tb_register_bfm;

  virtual tb_dut_if vif;
  int timeout = 2000;
  chandle batch;

  // Offsets as the register header gives them
  static tb_register_info map[$];
  static bit [15:0] RegId;
  static bit [15:0] RegBuild;
  static bit [15:0] RegIrqStatus;
  static bit [15:0] RegIrqEnable;
  static bit [15:0] RegPpsCount;
  static bit [15:0] RegStrayCount;
  static bit [15:0] ChCfg;
  static bit [15:0] ChSymRate;
  static bit [15:0] ChThreshold;
  static bit [15:0] ChStatus;
  static bit [15:0] ChWinOpenLo;
  static bit [15:0] ChWinOpenHi;
  static bit [15:0] ChWinLen;
  static bit [15:0] ChWinCmd;
  static bit [15:0] ChSampleCountLo;
  static bit [15:0] ChSampleCountHi;
  static bit [15:0] ChPpsLatchLo;
  static bit [15:0] ChPpsLatchHi;
  static bit [15:0] ChOk;
  static bit [15:0] ChRsFail;
  static bit [15:0] ChHdrFail;
  static bit [15:0] ChTruncated;
  static bit [15:0] ChUwMiss;
  static bit [15:0] ChPeakFail;
  static bit [15:0] ChDropped;
  static bit [15:0] ChWinDiscard;
  static bit [15:0] ChDetect;
  localparam longint FreeRun = -1;

  function new(virtual tb_dut_if vif);
    this.vif = vif;
    batch = tb_fw_batch();
    if (map.size() == 0) load_map();
  endfunction

  static function bit [15:0] offset(string name);
    int index = sw_reg_find(name);
    if (index < 0) begin
      tb_log::error({"the register header has no ", name});
      return 16'hFFFF;
    end
    return map[index].offset;
  endfunction

  static function void load_map();
    for (int index = 0; index < int'(sw_reg_count()); index++) begin
      tb_register_info info = new(index);
      map.push_back(info);
    end
    RegId = offset("ID");
    RegBuild = offset("BUILD");
    RegIrqStatus = offset("IRQ_STATUS");
    RegIrqEnable = offset("IRQ_ENABLE");
    RegPpsCount = offset("PPS_COUNT");
    RegStrayCount = offset("STRAY_COUNT");
    ChCfg = offset("CH_CFG");
    ChSymRate = offset("CH_SYM_RATE");
    ChThreshold = offset("CH_THRESHOLD");
    ChStatus = offset("CH_STATUS");
    ChWinOpenLo = offset("CH_WIN_OPEN_LO");
    ChWinOpenHi = offset("CH_WIN_OPEN_HI");
    ChWinLen = offset("CH_WIN_LEN");
    ChWinCmd = offset("CH_WIN_CMD");
    ChSampleCountLo = offset("CH_SAMPLE_COUNT_LO");
    ChSampleCountHi = offset("CH_SAMPLE_COUNT_HI");
    ChPpsLatchLo = offset("CH_PPS_LATCH_LO");
    ChPpsLatchHi = offset("CH_PPS_LATCH_HI");
    ChOk = offset("CH_OK");
    ChRsFail = offset("CH_RS_FAIL");
    ChHdrFail = offset("CH_HDR_FAIL");
    ChTruncated = offset("CH_TRUNCATED");
    ChUwMiss = offset("CH_UW_MISS");
    ChPeakFail = offset("CH_PEAK_FAIL");
    ChDropped = offset("CH_DROPPED");
    ChWinDiscard = offset("CH_WIN_DISCARD");
    ChDetect = offset("CH_DETECT");
  endfunction

  static function bit [15:0] channel_address(int channel, bit [15:0] offset);
    return 16'(sw_reg_address(channel, offset));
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

  task write_channel(int channel, bit [15:0] offset, bit [31:0] data);
    write_ok(channel_address(channel, offset), data);
  endtask

  // Offers a write and a read of one address from the same edge. together tells whether AW, W
  // and AR were all accepted at one clock edge.
  task write_read_together(bit [15:0] address, bit [31:0] write_data, output bit [31:0] read_data,
                           output bit together);
    bit [1:0] write_response;
    bit [1:0] read_response;
    longint write_cycle = -1;
    longint data_cycle = -1;
    longint read_cycle = -1;
    fork
      write(address, write_data, write_response);
      read(address, read_data, read_response);
      begin
        for (int cycles = 0; cycles < 50 && (write_cycle < 0 || data_cycle < 0 || read_cycle < 0); cycles++) begin
          @(posedge vif.clk);
          if (vif.awvalid && vif.awready && write_cycle < 0) write_cycle = tb_log::cycle();
          if (vif.wvalid && vif.wready && data_cycle < 0) data_cycle = tb_log::cycle();
          if (vif.arvalid && vif.arready && read_cycle < 0) read_cycle = tb_log::cycle();
        end
      end
    join
    together = write_cycle >= 0 && write_cycle == data_cycle && write_cycle == read_cycle;
    if (write_response != 2'b00) tb_log::error($sformatf("write to 0x%04h answered %0d", address, write_response));
    if (read_response != 2'b00) tb_log::error($sformatf("read of 0x%04h answered %0d", address, read_response));
  endtask

  // Firmware calls

  // Performs the accesses of the batch that the C call has just filled
  task run_batch(string call, int count);
    bit [31:0] address;
    bit [31:0] data;
    bit write;
    if (count < 0) begin
      tb_log::error({call, " refused its arguments"});
      return;
    end
    if (count != tb_fw_count(batch)) tb_log::error($sformatf("%s returned %0d for a batch of %0d", call, count, tb_fw_count(batch)));
    for (int index = 0; index < count; index++) begin
      tb_fw_access(batch, index, address, data, write);
      if (address[31:16] != 0) begin
        tb_log::error($sformatf("%s gave the address %08h", call, address));
        continue;
      end
      if (write) begin
        write_ok(address[15:0], data);
      end else begin
        read_ok(address[15:0], data);
        tb_fw_store(batch, index, data);
      end
    end
  endtask

  task sw_threshold(int channel, int unsigned threshold);
    run_batch("sw_threshold", fw_threshold(batch, channel, threshold));
  endtask

  task sw_chan_cfg(int channel, int unsigned sym_rate, int uw, real acq_range, bit enable = 1);
    run_batch("sw_chan_cfg", fw_chan_cfg(batch, channel, sym_rate, uw, acq_range, enable));
  endtask

  task sw_window(int channel, longint open_at, int unsigned len_sym = 0);
    run_batch("sw_window", fw_window(batch, channel, open_at, len_sym));
  endtask

  task sw_window_cancel(int channel);
    run_batch("sw_window_cancel", fw_window_cancel(batch, channel));
  endtask

  task sw_irq_enable(bit [31:0] mask);
    run_batch("sw_irq_enable", fw_irq_enable(batch, mask));
  endtask

  task sw_irq_clear(bit [31:0] mask);
    run_batch("sw_irq_clear", fw_irq_clear(batch, mask));
  endtask

  task sw_pps_latch(int channels, output longint sample_count[]);
    run_batch("sw_pps_latch", fw_pps_latch(batch, channels));
    sample_count = new[channels];
    foreach (sample_count[c]) sample_count[c] = longint'(sw_value48(batch, 2 * c));
  endtask

  task read_count(int channel, bit [15:0] low, output longint value);
    run_batch("sw_read48", fw_read48(batch, channel, low));
    value = longint'(sw_value48(batch, 0));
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
