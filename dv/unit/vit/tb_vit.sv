// Viterbi decoder unit testbench

module tb_vit #(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
);
  import sw_pkg::*;

  localparam int unsigned IndexWidth = $clog2(NumChannels);
  localparam int unsigned MaxBursts = 1024;
  localparam int unsigned MaxSymbols = 1 << 21;
  localparam int unsigned MaxBytes = 1 << 20;
  localparam longint unsigned CycleLimit = 64'd20_000_000;

  typedef enum int {
    KindPayload = 0,
    KindHdrFail = 1,
    KindCutInHeader = 2,
    KindAbort = 3,
    KindCutAfterHeader = 4
  } kind_e;

  typedef enum int {
    InIdle,
    InHeader,
    InHeaderWait,
    InDecide,
    InPayload
  } input_state_e;

  typedef struct {
    int channel;
    kind_e kind;
    int slot;
    logic [31:0] word;
    logic [39:0] header40;
    int symbols;
    int abort_at;
    int cut_at;
    int status;
    int symbol_offset;
    int byte_offset;
    int bytes;
    int raw_errors;
  } burst_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  sw_soft_if #(.NumChannels(NumChannels)) soft_ring ();
  sw_post_if #(.NumChannels(NumChannels)) post ();
  sw_header_if #(.NumChannels(NumChannels)) header ();
  sw_byte_if #(.NumChannels(NumChannels)) decoded ();

  sw_viterbi #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .soft_ring(soft_ring),
      .post     (post),
      .header   (header),
      .decoded  (decoded)
  );

  always #1 clk_i = !clk_i;

  // Stimulus tables
  burst_t bursts[MaxBursts];
  int num_bursts;
  logic [7:0] symbol_memory[MaxSymbols];
  logic [7:0] byte_memory[MaxBytes];
  int channel_bursts[NumChannels][$];

  // Input side per channel
  input_state_e in_state[NumChannels];
  int in_next[NumChannels];
  int in_written[NumChannels];
  int in_gap[NumChannels];
  int outstanding[NumChannels];

  // Output side per channel
  int out_next[NumChannels];
  int out_byte[NumChannels];
  logic slot_busy[NumChannels];
  int release_timer[NumChannels];

  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned beats = 0;
  longint unsigned markers = 0;
  longint unsigned headers_checked = 0;
  longint unsigned payload_steps = 0;
  longint unsigned raw_errors = 0;
  longint unsigned header_posted[NumChannels];
  longint unsigned header_wait_max = 0;
  logic header_held[NumChannels];
  int write_percent = 100;
  int ready_mode = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  task automatic load_vectors();
    string path;
    int file;
    int count;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = ".";
    end
    file = $fopen({path, "/bursts.txt"}, "r");
    if (file == 0) begin
      $display("FAIL cannot open %s/bursts.txt", path);
      $finish;
    end
    count = $fscanf(file, "%d", num_bursts);
    for (int index = 0; index < num_bursts; index++) begin
      burst_t burst;
      int kind;
      count = $fscanf(
          file,
          "%d %d %d %h %h %d %d %d %d %d %d %d %d",
          burst.channel,
          kind,
          burst.slot,
          burst.word,
          burst.header40,
          burst.symbols,
          burst.abort_at,
          burst.cut_at,
          burst.status,
          burst.symbol_offset,
          burst.byte_offset,
          burst.bytes,
          burst.raw_errors
      );
      if (count != 13) begin
        $display("FAIL malformed line %0d of bursts.txt", index + 1);
        $finish;
      end
      burst.kind = kind_e'(kind);
      bursts[index] = burst;
      channel_bursts[burst.channel].push_back(index);
      if (burst.kind == KindPayload) begin
        payload_steps += longint'(8 * burst.bytes) + longint'(TailBits);
        raw_errors += longint'(burst.raw_errors);
      end
    end
    $fclose(file);
    $readmemh({path, "/symbols.hex"}, symbol_memory);
    $readmemh({path, "/expected.hex"}, byte_memory);
  endtask

  function automatic int header_length(int index);
    return (bursts[index].kind == KindCutInHeader) ? bursts[index].cut_at : HeaderSymbols;
  endfunction

  function automatic int payload_length(int index);
    return (bursts[index].kind == KindAbort) ? bursts[index].abort_at : bursts[index].symbols;
  endfunction

  function automatic logic wants_write(int channel);
    int index;
    if (in_next[channel] >= channel_bursts[channel].size()) begin
      return 1'b0;
    end
    index = channel_bursts[channel][in_next[channel]];
    case (in_state[channel])
      InHeader:  return in_written[channel] < header_length(index);
      InPayload: return in_written[channel] < payload_length(index);
      default:   return 1'b0;
    endcase
  endfunction

  function automatic logic wants_post(int channel);
    int index;
    if (in_next[channel] >= channel_bursts[channel].size()) begin
      return 1'b0;
    end
    index = channel_bursts[channel][in_next[channel]];
    case (in_state[channel])
      InHeader: return in_written[channel] == header_length(index);
      InDecide: return 1'b1;
      InPayload:
      return (bursts[index].kind == KindAbort) && (in_written[channel] == payload_length(index));
      default: return 1'b0;
    endcase
  endfunction

  // Output checks against the reference bytes
  task automatic check_beat();
    int channel;
    int index;
    burst_t burst;
    logic expect_first;
    channel = int'(decoded.channel);
    beats++;
    if (channel >= int'(NumChannels) || out_next[channel] >= channel_bursts[channel].size()) begin
      fail($sformatf("unexpected beat on channel %0d", channel));
      return;
    end
    index = channel_bursts[channel][out_next[channel]];
    burst = bursts[index];
    expect_first = (out_byte[channel] == 0);
    if (decoded.slot != burst.slot[0]) begin
      fail($sformatf("channel %0d burst %0d slot %0d", channel, index, decoded.slot));
    end

    if (decoded.marker) begin
      markers++;
      if (burst.kind == KindPayload) begin
        fail($sformatf(
             "channel %0d burst %0d marker inside a payload at byte %0d",
             channel,
             index,
             out_byte[channel]
             ));
      end
      if (int'(decoded.status) != burst.status || !decoded.last ||
          decoded.first != expect_first) begin
        fail($sformatf(
             "channel %0d burst %0d marker status %0d first %0d last %0d",
             channel,
             index,
             decoded.status,
             decoded.first,
             decoded.last
             ));
      end
      if (out_byte[channel] != 0) begin
        slot_busy[channel] = 1'b0;
      end
      out_next[channel]++;
      out_byte[channel] = 0;
      outstanding[channel]--;
      return;
    end

    if (burst.kind != KindPayload && burst.kind != KindAbort) begin
      fail($sformatf("channel %0d burst %0d data byte for a marker burst", channel, index));
      return;
    end
    if (expect_first) begin
      if (slot_busy[channel]) begin
        fail($sformatf("channel %0d burst %0d started while its slot was busy", channel, index));
      end
      slot_busy[channel] = 1'b1;
    end
    if (out_byte[channel] >= burst.bytes) begin
      fail($sformatf("channel %0d burst %0d too many bytes", channel, index));
      return;
    end
    if (decoded.data != byte_memory[burst.byte_offset+out_byte[channel]]) begin
      fail($sformatf(
           "channel %0d burst %0d byte %0d got %02x expected %02x",
           channel,
           index,
           out_byte[channel],
           decoded.data,
           byte_memory[burst.byte_offset+out_byte[channel]]
           ));
    end
    if (decoded.first != expect_first ||
        decoded.last != (burst.kind == KindPayload && out_byte[channel] == burst.bytes - 1)) begin
      fail($sformatf(
           "channel %0d burst %0d byte %0d first %0d last %0d",
           channel,
           index,
           out_byte[channel],
           decoded.first,
           decoded.last
           ));
    end
    if (decoded.header != header_t'(burst.word)) begin
      fail($sformatf("channel %0d burst %0d header %08x", channel, index, decoded.header));
    end
    out_byte[channel]++;
    if (decoded.last) begin
      release_timer[channel] = $urandom_range(0, 3000);
      if (release_timer[channel] == 0) begin
        slot_busy[channel] = 1'b0;
      end
      out_next[channel]++;
      out_byte[channel] = 0;
      outstanding[channel]--;
    end
  endtask

  // One testbench cycle, driven at the falling edge
  task automatic drive_cycle();
    int candidates[$];
    int channel;
    int index;

    // Output handshake
    case (ready_mode)
      0: decoded.ready = 1'b1;
      1: decoded.ready = ($urandom_range(0, 99) < 50);
      2: decoded.ready = ($urandom_range(0, 99) < 5);
      default: decoded.ready = 1'b0;
    endcase
    if (decoded.valid && decoded.ready) begin
      check_beat();
    end

    // Payload slots
    for (int unsigned slot_channel = 0; slot_channel < NumChannels; slot_channel++) begin
      if (release_timer[slot_channel] > 0) begin
        release_timer[slot_channel]--;
        if (release_timer[slot_channel] == 0) begin
          slot_busy[slot_channel] = 1'b0;
        end
      end
      decoded.slot_free[slot_channel] = !slot_busy[slot_channel];
    end

    // Start of the next burst
    for (int unsigned start_channel = 0; start_channel < NumChannels; start_channel++) begin
      if (in_state[start_channel] == InIdle &&
          in_next[start_channel] < channel_bursts[start_channel].size()) begin
        if (in_gap[start_channel] > 0) begin
          in_gap[start_channel]--;
        end else if (outstanding[start_channel] < 2) begin
          in_state[start_channel]   = InHeader;
          in_written[start_channel] = 0;
        end
      end
    end

    // Soft symbol write
    soft_ring.valid = 1'b0;
    candidates.delete();
    for (int unsigned write_channel = 0; write_channel < NumChannels; write_channel++) begin
      if (wants_write(write_channel) && soft_ring.room[write_channel]) begin
        candidates.push_back(write_channel);
      end
    end
    if (candidates.size() > 0 && $urandom_range(0, 99) < write_percent) begin
      channel = candidates[$urandom_range(0, candidates.size()-1)];
      index = channel_bursts[channel][in_next[channel]];
      soft_ring.valid = 1'b1;
      soft_ring.channel = IndexWidth'(channel);
      if (in_state[channel] == InHeader) begin
        soft_ring.data = symbol_memory[bursts[index].symbol_offset+in_written[channel]];
      end else begin
        soft_ring.data = symbol_memory[bursts[index].symbol_offset+HeaderSymbols+
                                       in_written[channel]];
      end
      in_written[channel]++;
      if (in_state[channel] == InPayload && bursts[index].kind == KindPayload &&
          in_written[channel] == bursts[index].symbols) begin
        in_state[channel] = InIdle;
        in_next[channel]++;
        in_gap[channel] = $urandom_range(0, 20);
      end
    end

    // Post, at most one per cycle
    post.valid = 1'b0;
    candidates.delete();
    for (int unsigned post_channel = 0; post_channel < NumChannels; post_channel++) begin
      if (wants_post(post_channel) && $urandom_range(0, 3) != 0) begin
        candidates.push_back(post_channel);
      end
    end
    if (candidates.size() > 0) begin
      channel = candidates[$urandom_range(0, candidates.size()-1)];
      index = channel_bursts[channel][in_next[channel]];
      post.valid = 1'b1;
      post.channel = IndexWidth'(channel);
      post.slot = bursts[index].slot[0];
      post.header = header_t'(bursts[index].word);
      post.symbols = 16'(bursts[index].symbols);
      post.status = status_e'(bursts[index].status);
      case (in_state[channel])
        InHeader: begin
          if (bursts[index].kind == KindCutInHeader) begin
            void'($cast(post.kind, 2'd2));
            outstanding[channel]++;
            in_state[channel] = InIdle;
            in_next[channel]++;
          end else begin
            void'($cast(post.kind, 2'd0));
            in_state[channel] = InHeaderWait;
            header_posted[channel] = cycle;
            header_held[channel] = 1'b0;
          end
        end
        InDecide: begin
          outstanding[channel]++;
          if (bursts[index].kind == KindPayload || bursts[index].kind == KindAbort) begin
            void'($cast(post.kind, 2'd1));
            in_state[channel]   = InPayload;
            in_written[channel] = 0;
          end else begin
            void'($cast(post.kind, 2'd2));
            in_state[channel] = InIdle;
            in_next[channel]++;
          end
        end
        default: begin
          void'($cast(post.kind, 2'd3));
          in_state[channel] = InIdle;
          in_next[channel]++;
        end
      endcase
    end

    // Header result
    header.take = 1'b0;
    candidates.delete();
    for (int unsigned take_channel = 0; take_channel < NumChannels; take_channel++) begin
      if (ready_mode != 0) begin
        header_held[take_channel] = 1'b1;
      end
      if (in_state[take_channel] == InHeaderWait && header.ready[take_channel]) begin
        if (!header_held[take_channel] && cycle - header_posted[take_channel] > header_wait_max) begin
          header_wait_max = cycle - header_posted[take_channel];
        end
        if ($urandom_range(0, 1) == 0) begin
          candidates.push_back(take_channel);
        end
      end
    end
    if (candidates.size() > 0) begin
      channel = candidates[$urandom_range(0, candidates.size()-1)];
      index   = channel_bursts[channel][in_next[channel]];
      headers_checked++;
      if (header.bits[channel] != bursts[index].header40) begin
        fail($sformatf(
             "channel %0d burst %0d header %010x expected %010x",
             channel,
             index,
             header.bits[channel],
             bursts[index].header40
             ));
      end
      header.take = 1'b1;
      header.take_channel = IndexWidth'(channel);
      in_state[channel] = InDecide;
    end
  endtask

  function automatic logic finished();
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      if (in_next[channel] < channel_bursts[channel].size() ||
          out_next[channel] < channel_bursts[channel].size()) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic reset_state();
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      in_state[channel] = InIdle;
      in_next[channel] = 0;
      in_written[channel] = 0;
      in_gap[channel] = 0;
      outstanding[channel] = 0;
      out_next[channel] = 0;
      out_byte[channel] = 0;
      slot_busy[channel] = 1'b0;
      release_timer[channel] = 0;
    end
    beats = 0;
    markers = 0;
    headers_checked = 0;
    header_wait_max = 0;
    engine_cycles = 0;
    engine_steps = 0;
    write_percent = 100;
    ready_mode = 0;
  endtask

  // Engine throughput while it has work and the output is never held
  longint unsigned engine_cycles = 0;
  longint unsigned engine_steps = 0;

  always @(posedge clk_i) begin
    if (rst_ni && ready_mode == 0 && (u_dut.acs_active || u_dut.job_valid)) begin
      engine_cycles++;
    end
    if (rst_ni && ready_mode == 0 && u_dut.job_valid && u_dut.job_ready) begin
      engine_steps += longint'(u_dut.job.steps);
    end
  end

  // Reset while traffic continues, then the first access right after it
  task automatic reset_in_traffic();
    rst_ni = 1'b0;
    repeat (3) begin
      @(negedge clk_i);
      soft_ring.valid = 1'b1;
      soft_ring.channel = IndexWidth'($urandom_range(0, NumChannels - 1));
      soft_ring.data = 8'($urandom);
      post.valid = 1'b1;
      void'($cast(post.kind, 2'd0));
      post.channel  = IndexWidth'($urandom_range(0, NumChannels - 1));
      header.take   = 1'b0;
      decoded.ready = 1'b1;
      if (decoded.valid || header.ready != '0 || soft_ring.room != '1) begin
        fail("outputs not cleared in reset");
      end
    end
    reset_state();
    rst_ni = 1'b1;
  endtask

  initial begin
    load_vectors();
    reset_state();
    soft_ring.valid = 1'b0;
    post.valid = 1'b0;
    header.take = 1'b0;
    decoded.ready = 1'b0;
    decoded.slot_free = '1;

    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;

    // Part of the run, cut short by a reset
    repeat (3000) begin
      @(negedge clk_i);
      drive_cycle();
    end
    reset_in_traffic();
    cycle = 0;

    while (!finished() && cycle < CycleLimit) begin
      if (cycle > 0) begin
        @(negedge clk_i);
      end
      cycle++;
      if (cycle % 4000 == 0) begin
        ready_mode = $urandom_range(0, 5) < 3 ? 0 : int'($urandom_range(1, 3));
        write_percent = ($urandom_range(0, 3) == 0) ? 10 : 100;
      end
      drive_cycle();
    end
    repeat (200) begin
      @(negedge clk_i);
      decoded.ready = 1'b1;
      soft_ring.valid = 1'b0;
      post.valid = 1'b0;
      header.take = 1'b0;
      if (decoded.valid) begin
        fail("output after the last expected beat");
      end
    end

    $display("tb_vit: %0d bursts, %0d beats (%0d markers), %0d headers, %0d cycles", num_bursts,
             beats, markers, headers_checked, cycle);
    $display("tb_vit: %0d steps in whole payload bursts, %0d raw bit errors corrected",
             payload_steps, raw_errors);
    $display("tb_vit: longest header wait %0d cycles with the output free", header_wait_max);
    $display("tb_vit: engine %0d steps in %0d cycles with work, %0.1f Msteps/s at 575 MHz",
             engine_steps, engine_cycles, 575.0 * real'(engine_steps) / real'(engine_cycles));
    if (!finished()) begin
      for (int unsigned channel = 0; channel < NumChannels; channel++) begin
        $display("channel %0d: input %0d/%0d state %0d, output %0d/%0d byte %0d", channel,
                 in_next[channel], channel_bursts[channel].size(), in_state[channel],
                 out_next[channel], channel_bursts[channel].size(), out_byte[channel]);
      end
      fail("timeout");
    end
    if (errors == 0) begin
      $display("PASS tb_vit, %0d channels", NumChannels);
    end else begin
      $display("FAIL tb_vit with %0d errors", errors);
    end
    $finish;
  end

endmodule
