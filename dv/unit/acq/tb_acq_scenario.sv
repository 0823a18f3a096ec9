// Channel scenarios for the whole acquisition unit, with behavioural ingest and registers

module tb_acq_scenario #(
    parameter int unsigned NumChannels = 32
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   error_count
);

  import sw_pkg::*;

  localparam int unsigned MaxScenario = 16;
  localparam int unsigned RoundChannels = (NumChannels < 8) ? NumChannels : 8;
  localparam int unsigned Slots = RoundChannels + 1;
  localparam int unsigned MaxWindows = 4;
  localparam int unsigned MaxSamples = 8192;
  localparam int unsigned MaxLog = 64;
  localparam int unsigned ReturnLatency = 3;
  localparam int unsigned ArrivalSpacing = 4;
  localparam int unsigned DisableDelay = 100;
  localparam int unsigned OverflowCycle = 8000;
  localparam int unsigned ReplaceSample = 300;
  localparam int unsigned ReturnDelay = 200;
  localparam int unsigned RunLimit = 600000;
  localparam int unsigned DrainCycles = 4000;

  localparam int UpdateAck = 0;
  localparam int UpdateAcquire = 1;
  localparam int UpdateSearch = 2;
  localparam int UpdateTrack = 3;
  localparam int UpdateIdle = 4;
  localparam int UpdateFlush = 5;
  localparam int SpecialDisable = 1;
  localparam int SpecialOverflow = 2;
  localparam int SpecialReplace = 3;
  localparam int SpecialDrop = 4;
  localparam int SpecialReturn = 5;
  localparam int SpecialCancel = 6;

  sw_cfg_if #(.NumChannels(NumChannels)) cfg ();
  sw_acq_if #(.NumChannels(NumChannels)) acq ();
  sw_event_if #(.NumChannels(NumChannels)) events ();

  // Window sets behind the registers' view port
  typedef struct packed {
    logic valid;
    logic free_run;
    logic [CountWidth-1:0] open_at;
    logic [CountWidth-1:0] close_at;
  } window_t;

  window_t window_table[NumChannels];
  logic [NumChannels-1:0] window_new;
  logic [NumChannels-1:0] window_cancel;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_window_valid
    assign cfg.window_valid[channel]  = window_table[channel].valid;
    assign cfg.window_new[channel]    = window_new[channel];
    assign cfg.window_cancel[channel] = window_cancel[channel];
  end

  always @(posedge clk) begin
    cfg.window_view <= window_table[cfg.window_read_channel];
  end

  sw_acq #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg.acq),
      .acq   (acq.acq),
      .events(events.source)
  );

  // Scenarios from the vectors, run in rounds of up to RoundChannels channels. Channel c of a
  // round runs scenario round_base + c.
  int scenario_count;
  int round_base;
  int channel_count;
  int sample_count;
  int threshold[Slots];
  int acq_range[Slots];
  // Hold-off on entry: -1 none, otherwise the sample at which it ends
  longint rearm[Slots];
  int special[Slots];
  longint special_a[Slots];
  longint special_b[Slots];
  int window_count[Slots];
  longint window_free[Slots][MaxWindows];
  longint window_open[Slots][MaxWindows];
  longint window_close[Slots][MaxWindows];
  int stream_i[Slots][MaxSamples];
  int stream_q[Slots][MaxSamples];
  int expect_updates[Slots];
  longint expect_update[Slots][MaxLog][4];
  int expect_events[Slots];
  int expect_event[Slots][MaxLog];
  int expect_pops[Slots];
  int expect_pop[Slots][MaxLog];

  // Reads every scenario and keeps those of the round, the others go to the spare slot
  task automatic load_scenario();
    string path;
    int file;
    int count;
    int channel;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = ".";
    end
    file = $fopen({path, "/scenario.txt"}, "r");
    if (file == 0) begin
      $display("ERROR: cannot open %s/scenario.txt", path);
      error_count++;
      return;
    end
    count = $fscanf(file, "%d %d", scenario_count, sample_count);
    if (scenario_count > int'(MaxScenario)) begin
      $display("ERROR: %0d scenarios, at most %0d", scenario_count, MaxScenario);
      error_count++;
      scenario_count = MaxScenario;
    end
    for (int scenario = 0; scenario < scenario_count; scenario++) begin
      channel = (scenario >= round_base && scenario < round_base + int'(RoundChannels))
          ? scenario - round_base : int'(RoundChannels);
      count = $fscanf(
          file,
          "%d %d %d %d %d %d %d",
          threshold[channel],
          acq_range[channel],
          rearm[channel],
          special[channel],
          special_a[channel],
          special_b[channel],
          window_count[channel]
      );
      for (int window = 0; window < window_count[channel]; window++) begin
        count = $fscanf(
            file,
            "%d %d %d",
            window_free[channel][window],
            window_open[channel][window],
            window_close[channel][window]
        );
      end
      for (int n = 0; n < sample_count; n++) begin
        count = $fscanf(file, "%d %d", stream_i[channel][n], stream_q[channel][n]);
      end
      count = $fscanf(file, "%d", expect_updates[channel]);
      for (int index = 0; index < expect_updates[channel]; index++) begin
        count = $fscanf(
            file,
            "%d %d %d %d",
            expect_update[channel][index][0],
            expect_update[channel][index][1],
            expect_update[channel][index][2],
            expect_update[channel][index][3]
        );
      end
      count = $fscanf(file, "%d", expect_events[channel]);
      for (int index = 0; index < expect_events[channel]; index++) begin
        count = $fscanf(file, "%d", expect_event[channel][index]);
      end
      count = $fscanf(file, "%d", expect_pops[channel]);
      for (int index = 0; index < expect_pops[channel]; index++) begin
        count = $fscanf(file, "%d", expect_pop[channel][index]);
      end
    end
    $fclose(file);
    channel_count = scenario_count - round_base;
    if (channel_count > int'(RoundChannels)) channel_count = RoundChannels;
  endtask

  // Behavioural ingest and register state
  mode_e mode[NumChannels];
  longint cursor[NumChannels];
  logic fresh[NumChannels];
  logic rearm_wait[NumChannels];
  logic overflow[NumChannels];
  logic disable_request[NumChannels];
  int window_next[NumChannels];
  int disable_countdown[NumChannels];
  int return_countdown[NumChannels];
  logic returned[NumChannels];
  logic idle_request;
  longint cycle;
  longint enable_cycle;
  logic running;
  logic return_valid[ReturnLatency];
  int return_channel[ReturnLatency];
  longint return_count[ReturnLatency];

  // Logs
  int updates_seen[Slots];
  longint update_log[Slots][MaxLog][3];
  int events_seen[Slots];
  int event_log[Slots][MaxLog];
  int pops_seen[Slots];
  int pop_log[Slots][MaxLog];

  function automatic longint available(int channel);
    longint arrived;
    if (!running || cycle < enable_cycle) return 0;
    arrived = (cycle - enable_cycle) / ArrivalSpacing;
    return (arrived < sample_count) ? arrived : longint'(sample_count);
  endfunction

  function automatic void set_window(int channel);
    if (channel < channel_count && window_next[channel] < window_count[channel]) begin
      window_table[channel].valid = 1'b1;
      window_table[channel].free_run = window_free[channel][window_next[channel]] != 0;
      window_table[channel].open_at = CountWidth'(window_open[channel][window_next[channel]]);
      window_table[channel].close_at = CountWidth'(window_close[channel][window_next[channel]]);
    end else begin
      window_table[channel] = '0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || idle_request) begin
      if (!rst_n) cycle <= 0;
      else cycle <= cycle + 1;
      window_new <= '0;
      window_cancel <= '0;
      for (int stage = 0; stage < ReturnLatency; stage++) begin
        return_valid[stage] = 1'b0;
      end
      acq.sample_valid <= 1'b0;
      acq.pull_ready   <= 1'b0;
      for (int channel = 0; channel < NumChannels; channel++) begin
        mode[channel] = ModeIdle;
        cursor[channel] = 0;
        fresh[channel] = 1'b0;
        rearm_wait[channel] = 1'b0;
        overflow[channel] = 1'b0;
        disable_request[channel] = 1'b0;
        disable_countdown[channel] = 0;
        return_countdown[channel] = 0;
        returned[channel] = 1'b0;
        window_next[channel] = 0;
        window_table[channel] = '0;
      end
    end else begin
      cycle <= cycle + 1;
      window_new <= '0;
      window_cancel <= '0;

      // Enable the scenario channels
      if (running && cycle == enable_cycle) begin
        for (int channel = 0; channel < channel_count; channel++) begin
          mode[channel] = ModeSearch;
          fresh[channel] = 1'b1;
          rearm_wait[channel] = rearm[channel] != -1;
          cursor[channel] = 0;
        end
      end

      // Pull and return
      if (return_valid[ReturnLatency-1]) begin
        acq.sample_valid <= 1'b1;
        acq.sample_channel <= ($clog2(NumChannels))'(return_channel[ReturnLatency-1]);
        acq.sample.i <= SampleWidth'(stream_i[return_channel[ReturnLatency-1]]
            [return_count[ReturnLatency-1]]);
        acq.sample.q <= SampleWidth'(stream_q[return_channel[ReturnLatency-1]]
            [return_count[ReturnLatency-1]]);
        acq.sample_count <= CountWidth'(return_count[ReturnLatency-1]);
      end else begin
        acq.sample_valid <= 1'b0;
      end
      for (int stage = ReturnLatency - 1; stage > 0; stage--) begin
        return_valid[stage]   = return_valid[stage-1];
        return_channel[stage] = return_channel[stage-1];
        return_count[stage]   = return_count[stage-1];
      end
      return_valid[0] = 1'b0;
      if (acq.pull_valid && acq.pull_ready) begin
        return_valid[0]   = 1'b1;
        return_channel[0] = int'(acq.pull_channel);
        return_count[0]   = cursor[acq.pull_channel];
        cursor[acq.pull_channel]++;

        // ARM with CANCEL just before the step, which takes the next window of the list
        if (int'(acq.pull_channel) < channel_count && special[acq.pull_channel] == SpecialReplace
            && return_count[0] == ReplaceSample) begin
          window_next[acq.pull_channel]++;
          set_window(int'(acq.pull_channel));
          window_new[acq.pull_channel] <= 1'b1;
          window_cancel[acq.pull_channel] <= 1'b1;
        end

        // CANCEL alone, just before the step
        if (int'(acq.pull_channel) < channel_count && special[acq.pull_channel] == SpecialCancel
            && return_count[0] == special_a[acq.pull_channel]) begin
          window_next[acq.pull_channel]  = window_count[acq.pull_channel];
          window_table[acq.pull_channel] = '0;
          window_cancel[acq.pull_channel] <= 1'b1;
        end

        // Ring overflow seen by the step of this sample, which is dropped with the ones after it
        if (int'(acq.pull_channel) < channel_count && special[acq.pull_channel] == SpecialDrop
            && return_count[0] == special_a[acq.pull_channel]) begin
          overflow[acq.pull_channel] = 1'b1;
        end
      end

      // Mode updates
      if (acq.update_valid) begin
        int channel;
        int kind;
        longint value;
        channel = int'(acq.update_channel);
        value   = 0;
        if (acq.update_flush) begin
          kind = UpdateFlush;
          cursor[channel] = (channel < channel_count && special[channel] == SpecialDrop)
              ? special_b[channel] : available(channel);
          overflow[channel] = 1'b0;
        end else begin
          case (acq.update_mode)
            ModeIdle:  kind = UpdateIdle;
            ModeAcquire: begin
              kind  = UpdateAcquire;
              value = cursor[channel] - 1;
            end
            ModeTrack: kind = UpdateTrack;
            default: begin
              kind  = (mode[channel] == ModeAcquire) ? UpdateSearch : UpdateAck;
              value = (kind == UpdateSearch) ? cursor[channel] : 0;
            end
          endcase
        end
        if (mode[channel] == ModeIdle || mode[channel] == ModeTrack) begin
          $display("ERROR: update for channel %0d in mode %0d", channel, mode[channel]);
          error_count++;
        end
        if (channel < channel_count && updates_seen[channel] < MaxLog) begin
          update_log[channel][updates_seen[channel]][0] = kind;
          if (kind == UpdateTrack) begin
            update_log[channel][updates_seen[channel]][1] = longint'(acq.update_result.detect_count);
            update_log[channel][updates_seen[channel]][2] = longint'(acq.update_result.coarse_freq);
          end else begin
            update_log[channel][updates_seen[channel]][1] = value;
            update_log[channel][updates_seen[channel]][2] = 0;
          end
          updates_seen[channel]++;
        end
        mode[channel] = acq.update_mode;
        fresh[channel] = 1'b0;
        rearm_wait[channel] = 1'b0;
        if (acq.update_mode == ModeIdle) begin
          disable_request[channel] = 1'b0;
        end
        if (acq.update_mode == ModeAcquire && channel < channel_count
            && special[channel] == SpecialDisable) begin
          disable_countdown[channel] = DisableDelay;
        end
        if (acq.update_mode == ModeTrack && channel < channel_count
            && special[channel] == SpecialReturn && !returned[channel]) begin
          return_countdown[channel] = ReturnDelay;
        end
      end

      // Window retirement
      if (cfg.window_pop) begin
        int channel;
        channel = int'(cfg.window_pop_channel);
        if (channel < channel_count && pops_seen[channel] < MaxLog) begin
          pop_log[channel][pops_seen[channel]] = int'(cfg.window_pop_discarded);
          pops_seen[channel]++;
        end
        window_next[channel]++;
        set_window(channel);
      end

      if (events.valid) begin
        int channel;
        channel = int'(events.channel);
        if (channel < channel_count && events_seen[channel] < MaxLog) begin
          event_log[channel][events_seen[channel]] = int'(events.kind);
          events_seen[channel]++;
        end
      end

      // Disable and overflow
      for (int channel = 0; channel < channel_count; channel++) begin
        if (disable_countdown[channel] > 0) begin
          disable_countdown[channel]--;
          if (disable_countdown[channel] == 0) begin
            disable_request[channel] = 1'b1;
          end
        end
        if (special[channel] == SpecialOverflow && running
            && cycle == enable_cycle + OverflowCycle) begin
          overflow[channel] = 1'b1;
        end

        // Back to search after a burst of unknown length
        if (return_countdown[channel] > 0) begin
          return_countdown[channel]--;
          if (return_countdown[channel] == 0) begin
            returned[channel] = 1'b1;
            mode[channel] = ModeSearch;
            fresh[channel] = 1'b1;
            rearm_wait[channel] = 1'b1;
            cursor[channel] = special_a[channel];
          end
        end
      end

      acq.pull_ready <= ($urandom % 4) != 0;
    end

    for (int channel = 0; channel < NumChannels; channel++) begin
      acq.mode[channel] <= mode[channel];
      acq.fresh[channel] <= fresh[channel];
      acq.rearm_wait[channel] <= rearm_wait[channel];
      acq.rearm_known[channel] <= rearm_wait[channel] && channel < channel_count
          && rearm[channel] >= 0;
      acq.rearm_at[channel] <= (channel < channel_count && rearm[channel] >= 0)
          ? CountWidth'(rearm[channel]) : '0;
      acq.overflow[channel] <= overflow[channel];
      acq.disable_request[channel] <= disable_request[channel];
      acq.sample_ready[channel] <= (mode[channel] != ModeIdle) && (cursor[channel] < available(
          channel
      ));
    end
  end

  initial begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      cfg.threshold[channel] = '0;
      cfg.sym_rate[channel] = SymRateWidth'(64000 * (channel + 1));
      cfg.uw_select[channel] = 2'(channel);
      cfg.acq_range[channel] = '0;
      window_table[channel] = '0;
      cfg.enable[channel] = 1'b0;
    end
  end

  // Compare the logs with the model
  task automatic check_channel(int channel);
    if (updates_seen[channel] != expect_updates[channel]) begin
      $display("ERROR: scenario %0d has %0d updates, expected %0d", round_base + channel,
               updates_seen[channel], expect_updates[channel]);
      error_count++;
    end
    for (
        int index = 0; index < updates_seen[channel] && index < expect_updates[channel]; index++
    ) begin
      longint kind;
      longint freq_error;
      kind = expect_update[channel][index][0];
      if (update_log[channel][index][0] != kind) begin
        $display("ERROR: scenario %0d update %0d is kind %0d, expected %0d", round_base + channel,
                 index, update_log[channel][index][0], kind);
        error_count++;
      end else if (update_log[channel][index][1] != expect_update[channel][index][1]) begin
        $display("ERROR: scenario %0d update %0d at sample %0d, expected %0d", round_base + channel,
                 index, update_log[channel][index][1], expect_update[channel][index][1]);
        error_count++;
      end else if (kind == UpdateTrack) begin
        freq_error = update_log[channel][index][2] - expect_update[channel][index][2];
        if (freq_error < 0) freq_error = -freq_error;
        if (freq_error > expect_update[channel][index][3]) begin
          $display("ERROR: scenario %0d coarse frequency %0d, expected %0d", round_base + channel,
                   update_log[channel][index][2], expect_update[channel][index][2]);
          error_count++;
        end
      end
    end
    if (events_seen[channel] != expect_events[channel]) begin
      $display("ERROR: scenario %0d has %0d events, expected %0d", round_base + channel,
               events_seen[channel], expect_events[channel]);
      error_count++;
    end else begin
      for (int index = 0; index < events_seen[channel]; index++) begin
        if (event_log[channel][index] != expect_event[channel][index]) begin
          $display("ERROR: scenario %0d event %0d is %0d, expected %0d", round_base + channel,
                   index, event_log[channel][index], expect_event[channel][index]);
          error_count++;
        end
      end
    end
    if (pops_seen[channel] != expect_pops[channel]) begin
      $display("ERROR: scenario %0d has %0d window pops, expected %0d", round_base + channel,
               pops_seen[channel], expect_pops[channel]);
      error_count++;
    end else begin
      for (int index = 0; index < pops_seen[channel]; index++) begin
        if (pop_log[channel][index] != expect_pop[channel][index]) begin
          $display("ERROR: scenario %0d pop %0d discarded %0d, expected %0d", round_base + channel,
                   index, pop_log[channel][index], expect_pop[channel][index]);
          error_count++;
        end
      end
    end
  endtask

  function automatic bit settled();
    for (int channel = 0; channel < channel_count; channel++) begin
      if ((mode[channel] == ModeSearch || mode[channel] == ModeAcquire)
          && cursor[channel] < sample_count) begin
        return 1'b0;
      end
      if (return_countdown[channel] > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    int waited;
    done = 1'b0;
    running = 1'b0;
    idle_request = 1'b0;
    error_count = 0;
    enable_cycle = 0;
    scenario_count = 0;
    channel_count = 0;
    wait (start);
    round_base = 0;
    do begin
      for (int channel = 0; channel < Slots; channel++) begin
        updates_seen[channel] = 0;
        events_seen[channel] = 0;
        pops_seen[channel] = 0;
      end
      load_scenario();
      for (int channel = 0; channel < channel_count; channel++) begin
        cfg.threshold[channel] = ThresholdWidth'(threshold[channel]);
        cfg.acq_range[channel] = AcqRangeWidth'(acq_range[channel]);
        set_window(channel);
      end
      @(posedge clk);
      enable_cycle = cycle + 10;
      running = 1'b1;
      waited = 0;
      while (!(settled() && cycle > enable_cycle) && waited < RunLimit) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= RunLimit) begin
        $display("ERROR: scenario round from %0d did not finish", round_base);
        error_count++;
      end
      repeat (DrainCycles) @(posedge clk);
      for (int channel = 0; channel < channel_count; channel++) begin
        check_channel(channel);
        $display("scenario %0d: %0d updates, %0d events, %0d window pops", round_base + channel,
                 updates_seen[channel], events_seen[channel], pops_seen[channel]);
      end

      // Every channel idle with empty windows before the next round
      running = 1'b0;
      @(negedge clk);
      idle_request = 1'b1;
      repeat (4) @(posedge clk);
      @(negedge clk);
      idle_request = 1'b0;
      repeat (4) @(posedge clk);
      round_base += RoundChannels;
    end while (round_base < scenario_count);
    $display("scenarios finished at cycle %0d", cycle);
    done = 1'b1;
  end

endmodule
