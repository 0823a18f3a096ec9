// Timing and carrier recovery for one symbol of one channel per issue. The Farrow filter
// forms five interpolants a sample apart, the CORDIC derotates them by the carrier NCO, and
// the loops, lock detector, Es/N0 estimator and soft quantizer then update the channel's
// context. Every issue leaves as one symbol record after a fixed latency, and the record's
// pass-through fields wait in a small FIFO meanwhile.

module sw_demod
  import sw_pkg::*;
  import sw_demod_pkg::*;
  import sw_fsync_pkg::ReferenceWidth;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    sw_issue_if.sink    issue,
    sw_symbol_if.source symbol
);

  // The record enters the FIFO once the front end has its NCO phase, and leaves when the back
  // end has finished, which fixes the latency at 38 cycles. The Es/N0 reading comes later and
  // waits in a FIFO of its own.
  localparam int unsigned EntryDelay = 7;
  localparam int unsigned EsN0Delay = 12;
  localparam int unsigned ResultDelay = 6;
  // Entries stay from cycle 8 to cycle 37 after their issue, so with issues 8 cycles apart at
  // most four are held
  localparam int unsigned FifoDepth = 4;
  localparam logic [SymbolCountWidth-1:0] SymbolCountMax = '1;

  typedef struct packed {
    logic [ChannelIndexWidth-1:0] channel;
    logic first;
    logic flush;
    logic uw_found;
    logic [CountWidth-1:0] base_count;
    logic [CountWidth-1:0] tau_sample;
    acq_result_t init;
    ctx_t ctx;
    logic [NcoWidth-1:0] phase_tau;
    logic [NcoWidth-1:0] estimate_tau;
    logic [OffsetIndexWidth-1:0] offset_index;
    logic offset_negative;
    logic signed [PredictionWidth-1:0] prediction_i;
    logic signed [PredictionWidth-1:0] prediction_q;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  logic captured;
  logic [ChannelIndexWidth-1:0] channel;
  logic first;
  logic flush;
  // The Farrow filter's mu, reset for a fresh burst as the symbol is captured. Taken from ctx,
  // the flush test sat in front of the square's multiplier and missed 575 MHz.
  logic [MuWidth-1:0] farrow_mu;
  logic [CountWidth-1:0] base_count;
  logic [CountWidth-1:0] tau_sample;
  logic [NcoWidth-1:0] estimate_tau_next;
  logic [NcoWidth-1:0] estimate_tau;
  sample_t [IssueSamples-1:0] samples;
  acq_result_t init;
  ctx_t issued_ctx;
  ctx_t ctx;

  logic [EntryDelay-1:0] entry_delay;
  logic [NcoWidth-1:0] phase_tau;
  logic [CordicPhaseWidth-1:0] phases[NumInterp];
  logic signed [EsN0Width-1:0] esn0;
  logic fresh;
  logic [EsN0Delay-1:0] esn0_delay;
  logic signed [EsN0Width-1:0] entry_esn0;
  // Es/N0 FIFO status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic esn0_ready;
  logic esn0_valid;
  logic [$clog2(FifoDepth+1)-1:0] esn0_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OffsetIndexWidth-1:0] offset_index;
  logic offset_negative;
  logic signed [PredictionWidth-1:0] prediction_i;
  logic signed [PredictionWidth-1:0] prediction_q;
  entry_t entry_in;
  entry_t entry;
  logic entry_push;
  logic entry_pop;
  // FIFO status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic entry_ready;
  logic entry_valid;
  logic [$clog2(FifoDepth+1)-1:0] entry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cplx_t [NumInterp-2:0] staging;
  logic [ResultDelay-1:0] result_delay;

  logic [NcoWidth-1:0] loop_phase;
  logic signed [FreqWidth-1:0] loop_freq;
  logic [MuWidth-1:0] loop_mu;
  logic signed [TimingIntegratorWidth-1:0] loop_integrator;
  logic [StepWidth-1:0] loop_advance;
  logic [LevelWidth-1:0] lock_energy;
  logic signed [LockMetricWidth-1:0] lock_metric;
  logic [LockActivityWidth-1:0] lock_activity;
  logic locked;
  logic [LevelWidth-1:0] amplitude;
  soft_t decision;
  logic [MomentCountWidth-1:0] moment_count;
  logic [MomentAbsWidth-1:0] moment_abs;
  logic [MomentSquareWidth-1:0] moment_square;
  preamble_moments_t preamble_moments;

  typedef struct packed {
    logic vector;
    cplx_estimate_t sum;
    logic rotate;
    logic [CordicPhaseWidth-1:0] phase;
  } vector_request_t;

  localparam int unsigned VectorRequestWidth = $bits(vector_request_t);

  vector_request_t vector_in;
  vector_request_t vector_out;
  logic vector_pop;
  // Request FIFO status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic vector_ready;
  logic vector_valid;
  logic [1:0] vector_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inject;
  cplx_estimate_t inject_sum;
  logic rotate_pending;
  logic rotate;
  logic [CordicPhaseWidth-1:0] rotate_phase;
  logic signed [FarrowWidth-1:0] raw_tau_i;
  logic signed [FarrowWidth-1:0] raw_tau_q;
  logic signed [AngleWidth-1:0] block_angle;
  logic signed [InterpWidth-1:0] block_level;
  cplx_t estimate_point;
  cplx_estimate_t estimate_sum;
  logic [NcoWidth-1:0] estimate_phase;
  logic signed [EarlyWidth-1:0] early;
  logic signed [AngleWidth-1:0] last_angle;
  logic signed [LagWidth-1:0] lag_sum;
  logic seed_valid;
  logic [ReferenceWidth-1:0] seed_angle;
  logic early_load;
  logic level_restart;
  logic [LevelWidth-1:0] restart_amplitude;
  logic signed [InterpWidth-1:0] previous_half_i;
  logic previous_sign_i;
  logic previous_sign_q;
  logic [MomentAbsWidth-1:0] equalized_abs;
  logic [MomentSquareWidth-1:0] equalized_square;
  logic [MomentSquareWidth-1:0] equalized_isi;
  cplx_t [EqualizerDelay-1:0] delayed;
  logic [EqualizerDelay-2:0] past_sign_i;
  logic [EqualizerDelay-1:0] past_sign_q;
  tap_t [EqualizerTaps-1:0] taps;
  logic [DataScoreWidth-1:0] data_score;
  logic data_seen;
  logic loaded;

  sw_demod_interp_if filtered ();
  sw_demod_interp_if interp ();
  sw_demod_rotated_if rotated ();
  sw_demod_measure_if measure ();

  // Issue capture, held for the eight cycles to the next issue
  always_ff @(posedge clk_i) begin
    if (issue.valid) begin
      channel <= issue.channel;
      first <= issue.first;
      flush <= issue.flush;
      base_count <= issue.base_count;
      samples <= issue.samples;
      init <= issue.init;
      issued_ctx <= issue.ctx;
      farrow_mu <= (issue.first && !issue.flush) ? '0 : issue.ctx.timing.mu;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      captured <= 1'b0;
    end else begin
      captured <= issue.valid;
    end
  end

  // Context of the symbol, fresh loop state on the first symbol of a burst. The frame sync
  // section is not valid on that symbol either, so its UW flag is read as clear.
  always_comb begin
    ctx = issued_ctx;
    if (first && !flush) begin
      ctx.timing = '0;
      ctx.carrier = '0;
      ctx.carrier.coarse_freq = init.coarse_freq;
      ctx.carrier.detect_count = init.detect_count;
      ctx.carrier.locked = 1'b1;
    end
  end

  // Phase of the preamble estimate at tau. It runs at the coarse frequency, and from symbol 34
  // on also at the early frequency that symbol 33 left in the context.
  always_comb begin
    estimate_tau_next = ctx.carrier.estimate_phase;
    if (!first) begin
      estimate_tau_next = estimate_tau_next + NcoWidth'(ctx.carrier.coarse_freq);
      if (ctx.carrier.symbol_count > SymbolCountWidth'(EarlySymbol)) begin
        estimate_tau_next = estimate_tau_next + NcoWidth'(ctx.carrier.early);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (captured) begin
      tau_sample   <= base_count + CountWidth'(2);
      estimate_tau <= estimate_tau_next;
    end
  end

  // Front end
  sw_carrier_nco u_nco (
      .clk_i        (clk_i),
      .advance_i    (!first),
      .phase_i      ({ctx.carrier.phase, ctx.carrier.phase_fraction}),
      .coarse_freq_i(ctx.carrier.coarse_freq),
      .freq_i       (ctx.carrier.freq),
      .phase_tau_o  (phase_tau),
      .phases_o     (phases)
  );

  sw_farrow u_farrow (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (captured),
      .samples_i(samples),
      .mu_i     (farrow_mu),
      .phases_i (phases),
      .interp   (filtered.source)
  );

  // Block sum requests, and the point at tau turned by the estimate's phase. They queue from
  // issue to the end of the Farrow output, because the next issue can arrive before the filter
  // has finished this one. A follow half takes the slot of the preamble blocks, which is idle
  // from symbol 98 on.
  always_comb begin
    vector_in = '0;
    vector_in.vector = !first && !flush && !issued_ctx.fsync.uw_found &&
        (estimate_block_end(ctx.carrier.symbol_count) ||
         follow_half_end(ctx.carrier.symbol_count, ctx.carrier.early));
    vector_in.sum = ctx.carrier.estimate_sum;
    vector_in.rotate = !first && !flush && !issued_ctx.fsync.uw_found &&
        ctx.carrier.symbol_count >= SymbolCountWidth'(EstimateStartSymbol) &&
        ctx.carrier.symbol_count < SymbolCountWidth'(LoadSymbol);
    vector_in.phase = estimate_tau_next[NcoWidth-1-:CordicPhaseWidth];
  end

  assign vector_pop = filtered.valid && (filtered.index == 3'(NumInterp - 1));

  sw_fifo #(
      .Width(VectorRequestWidth),
      .Depth(2)
  ) u_vector_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (captured),
      .in_ready_o (vector_ready),
      .in_data_i  (vector_in),
      .out_valid_o(vector_valid),
      .out_ready_i(vector_pop),
      .out_data_o (vector_out),
      .count_o    (vector_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inject <= 1'b0;
      rotate_pending <= 1'b0;
      rotate <= 1'b0;
    end else begin
      inject <= vector_pop && vector_out.vector;
      rotate_pending <= vector_pop && vector_out.rotate;
      rotate <= rotate_pending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vector_pop) begin
      inject_sum   <= vector_out.sum;
      rotate_phase <= vector_out.phase;
    end
  end

  always_ff @(posedge clk_i) begin
    if (filtered.valid && (filtered.index == 3'd1)) begin
      raw_tau_i <= filtered.i;
      raw_tau_q <= filtered.q;
    end
  end

  // The block sum follows the fifth interpolant into the CORDIC, and the point at tau comes again
  // a cycle later with the estimate's phase
  always_comb begin
    interp.valid  = filtered.valid || inject || rotate;
    interp.vector = !filtered.valid && inject;
    interp.phase  = filtered.phase;
    if (filtered.valid) begin
      interp.index = filtered.index;
      interp.i = filtered.i;
      interp.q = filtered.q;
    end else if (inject) begin
      interp.index = 3'(VectorIndex);
      interp.i = FarrowWidth'(inject_sum.i >>> VectorShift);
      interp.q = FarrowWidth'(inject_sum.q >>> VectorShift);
    end else begin
      interp.index = 3'(EstimateIndex);
      interp.i = raw_tau_i;
      interp.q = raw_tau_q;
      interp.phase = rotate_phase;
    end
  end

  // The first symbol of a burst starts with empty moments and no taps, as ctx does. An empty
  // preamble count keeps the stale sums out.
  assign fresh = issue.first && !issue.flush;

  sw_esn0 u_esn0 (
      .clk_i             (clk_i),
      .load_i            (issue.valid),
      .count_i           (fresh ? '0 : issue.ctx.carrier.moment_count),
      .abs_i             (issue.ctx.carrier.moment_abs),
      .square_i          (issue.ctx.carrier.moment_square),
      .equalized_abs_i   (issue.ctx.carrier.equalized_abs),
      .equalized_square_i(issue.ctx.carrier.equalized_square),
      .isi_i             (issue.ctx.carrier.equalized_isi),
      .coarse_freq_i     (issue.ctx.carrier.coarse_freq),
      .freq_i            (issue.ctx.carrier.freq),
      .preamble_count_i  (fresh ? '0 : issue.ctx.carrier.preamble_moments.count),
      .preamble_sum_i_i  (issue.ctx.carrier.preamble_moments.sum_i),
      .preamble_sum_q_i  (issue.ctx.carrier.preamble_moments.sum_q),
      .preamble_square_i (issue.ctx.carrier.preamble_moments.square),
      .esn0_o            (esn0),
      .offset_index_o    (offset_index),
      .offset_negative_o (offset_negative)
  );

  sw_esn0_predict u_esn0_predict (
      .clk_i         (clk_i),
      .load_i        (issue.valid),
      .delayed_i     (issue.ctx.carrier.delayed),
      .past_sign_i_i (issue.ctx.carrier.past_sign_i),
      .past_sign_q_i (issue.ctx.carrier.past_sign_q),
      .taps_i        ((issue.first && !issue.flush) ? '0 : issue.ctx.carrier.taps),
      .prediction_i_o(prediction_i),
      .prediction_q_o(prediction_q)
  );

  sw_cordic u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .interp (interp.sink),
      .rotated(rotated.source)
  );

  // Record FIFO
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_delay <= '0;
    end else begin
      entry_delay <= {entry_delay[EntryDelay-2:0], captured};
    end
  end

  always_comb begin
    entry_in = '0;
    entry_in.channel = channel;
    entry_in.first = first;
    entry_in.flush = flush;
    entry_in.uw_found = !first && issued_ctx.fsync.uw_found;
    entry_in.base_count = base_count;
    entry_in.tau_sample = tau_sample;
    entry_in.init = init;
    entry_in.ctx = ctx;
    entry_in.phase_tau = phase_tau;
    entry_in.estimate_tau = estimate_tau;
    entry_in.offset_index = offset_index;
    entry_in.offset_negative = offset_negative;
    entry_in.prediction_i = prediction_i;
    entry_in.prediction_q = prediction_q;
  end

  assign entry_push = entry_delay[EntryDelay-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      esn0_delay <= '0;
    end else begin
      esn0_delay <= {esn0_delay[EsN0Delay-2:0], captured};
    end
  end

  sw_fifo #(
      .Width(EsN0Width),
      .Depth(FifoDepth)
  ) u_esn0_readings (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (esn0_delay[EsN0Delay-1]),
      .in_ready_o (esn0_ready),
      .in_data_i  (esn0),
      .out_valid_o(esn0_valid),
      .out_ready_i(entry_pop),
      .out_data_o (entry_esn0),
      .count_o    (esn0_count)
  );

  sw_fifo #(
      .Width(EntryWidth),
      .Depth(FifoDepth)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_push),
      .in_ready_o (entry_ready),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o (entry),
      .count_o    (entry_count)
  );

  // Interpolants of one symbol
  always_ff @(posedge clk_i) begin
    if (rotated.valid && (rotated.index < 3'(NumInterp - 1))) begin
      staging[2'(rotated.index)] <= rotated.value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rotated.valid && (rotated.index == 3'(VectorIndex))) begin
      block_angle <= rotated.angle;
      block_level <= rotated.value.i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rotated.valid && (rotated.index == 3'(EstimateIndex))) begin
      estimate_point <= rotated.value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rotated.valid && (rotated.index == 3'(NumInterp - 1))) begin
      measure.interp <= {rotated.value, staging[NumInterp-2:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      measure.valid <= 1'b0;
      result_delay  <= '0;
    end else begin
      measure.valid <= rotated.valid && (rotated.index == 3'(NumInterp - 1));
      result_delay  <= {result_delay[ResultDelay-2:0], measure.valid};
    end
  end

  // Back end
  sw_carrier_loop u_carrier_loop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .measure          (measure.sink),
      .phase_tau_i      (entry.phase_tau),
      .freq_i           (entry.ctx.carrier.freq),
      .amplitude_i      (entry.ctx.carrier.amplitude),
      .symbol_count_i   (entry.ctx.carrier.symbol_count),
      .track_count_i    (entry.ctx.carrier.uw_seen ? entry.ctx.carrier.moment_count : '0),
      .since_detect_i   (FreezeCountWidth'(entry.base_count - entry.ctx.carrier.detect_count)),
      .uw_found_i       (entry.uw_found),
      .uw_seen_i        (entry.ctx.carrier.uw_seen),
      .data_block_seen_i(entry.ctx.fsync.blocks.data_seen != '0),
      .activity_i       (entry.ctx.carrier.score.lock_activity),
      .data_score_i     (entry.ctx.carrier.score.preamble.data_score),
      .data_seen_i      (entry.ctx.carrier.score.preamble.data_seen),
      .data_score_o     (data_score),
      .data_seen_o      (data_seen),
      .loaded_i         (entry.ctx.carrier.loaded),
      .loaded_o         (loaded),
      .phase_o          (loop_phase),
      .freq_o           (loop_freq),

      .block_angle_i      (block_angle),
      .block_level_i      (block_level),
      .estimate_point_i   (estimate_point),
      .estimate_tau_i     (entry.estimate_tau),
      .estimate_phase_i   (entry.ctx.carrier.estimate_phase),
      .estimate_sum_i     (entry.ctx.carrier.estimate_sum),
      .early_i            (entry.ctx.carrier.early),
      .last_angle_i       (entry.ctx.carrier.last_angle),
      .lag_sum_i          (entry.ctx.carrier.lag_sum),
      .estimate_sum_o     (estimate_sum),
      .estimate_phase_o   (estimate_phase),
      .early_o            (early),
      .last_angle_o       (last_angle),
      .lag_sum_o          (lag_sum),
      .seed_valid_o       (seed_valid),
      .seed_angle_o       (seed_angle),
      .level_restart_o    (level_restart),
      .restart_amplitude_o(restart_amplitude),
      .early_load_o       (early_load),

      .previous_half_i_i(entry.ctx.carrier.previous_half_i),
      .previous_sign_i_i(entry.ctx.carrier.previous_sign_i),
      .previous_sign_q_i(entry.ctx.carrier.previous_sign_q),
      .previous_half_i_o(previous_half_i),
      .previous_sign_i_o(previous_sign_i),
      .previous_sign_q_o(previous_sign_q)
  );

  sw_timing_loop u_timing_loop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .measure     (measure.sink),
      .mu_i        (entry.ctx.timing.mu),
      .integrator_i(entry.ctx.timing.integrator),
      .amplitude_i (entry.ctx.carrier.amplitude),
      .uw_found_i  (entry.uw_found),
      .uw_seen_i   (entry.ctx.carrier.uw_seen),
      .activity_i  (entry.ctx.carrier.score.lock_activity),
      .mu_o        (loop_mu),
      .integrator_o(loop_integrator),
      .advance_o   (loop_advance)
  );

  sw_lock_detector u_lock_detector (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .measure          (measure.sink),
      .amplitude_i      (entry.ctx.carrier.amplitude),
      .energy_i         (entry.ctx.carrier.lock_energy),
      .metric_i         (entry.ctx.carrier.lock_metric),
      .uw_found_i       (entry.uw_found),
      .uw_seen_i        (entry.ctx.carrier.uw_seen),
      .previous_sign_i_i(entry.ctx.carrier.previous_sign_i),
      .previous_sign_q_i(entry.ctx.carrier.previous_sign_q),
      .activity_i       (entry.ctx.carrier.score.lock_activity),
      .energy_o         (lock_energy),
      .metric_o         (lock_metric),
      .activity_o       (lock_activity),
      .locked_o         (locked)
  );

  sw_esn0_moments u_moments (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .measure           (measure.sink),
      .count_i           (entry.ctx.carrier.moment_count),
      .abs_i             (entry.ctx.carrier.moment_abs),
      .square_i          (entry.ctx.carrier.moment_square),
      .equalized_abs_i   (entry.ctx.carrier.equalized_abs),
      .equalized_square_i(entry.ctx.carrier.equalized_square),
      .isi_i             (entry.ctx.carrier.equalized_isi),
      .uw_found_i        (entry.uw_found),
      .uw_seen_i         (entry.ctx.carrier.uw_seen),
      .loaded_i          (entry.ctx.carrier.loaded),
      .activity_i        (entry.ctx.carrier.score.lock_activity),
      .amplitude_i       (entry.ctx.carrier.amplitude),
      .offset_index_i    (entry.offset_index),
      .offset_negative_i (entry.offset_negative),
      .count_o           (moment_count),
      .abs_o             (moment_abs),
      .square_o          (moment_square),
      .equalized_abs_o   (equalized_abs),
      .equalized_square_o(equalized_square),
      .isi_o             (equalized_isi),

      .delayed_i     (entry.ctx.carrier.delayed),
      .past_sign_i_i (entry.ctx.carrier.past_sign_i),
      .past_sign_q_i (entry.ctx.carrier.past_sign_q),
      .taps_i        (entry.ctx.carrier.taps),
      .prediction_i_i(entry.prediction_i),
      .prediction_q_i(entry.prediction_q),
      .delayed_o     (delayed),
      .past_sign_i_o (past_sign_i),
      .past_sign_q_o (past_sign_q),
      .taps_o        (taps)
  );

  sw_esn0_preamble u_preamble_moments (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .measure       (measure.sink),
      .moments_i     (entry.ctx.carrier.preamble_moments),
      .oldest_i      (entry.ctx.carrier.delayed[EqualizerDelay-1]),
      .symbol_count_i(entry.ctx.carrier.symbol_count),
      .amplitude_i   (entry.ctx.carrier.amplitude),
      .data_seen_i   (entry.ctx.carrier.score.preamble.data_seen),
      .uw_found_i    (entry.uw_found),
      .uw_seen_i     (entry.ctx.carrier.uw_seen),
      .moments_o     (preamble_moments)
  );

  sw_soft_quantizer u_soft_quantizer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .measure            (measure.sink),
      .amplitude_i        (entry.ctx.carrier.amplitude),
      .symbol_count_i     (entry.ctx.carrier.symbol_count),
      .restart_i          (level_restart),
      .restart_amplitude_i(restart_amplitude),
      .amplitude_o        (amplitude),
      .decision_o         (decision)
  );

  // Symbol record
  assign entry_pop = result_delay[ResultDelay-1];

  always_ff @(posedge clk_i) begin
    symbol_t record;
    if (entry_pop) begin
      record = '0;
      record.first = entry.first;
      record.flush = entry.flush;
      record.base_count = entry.base_count;
      record.init = entry.init;
      record.ctx = entry.ctx;
      // A flush record keeps the instant its symbol would have had, from which frame sync
      // projects the end of a truncated payload
      record.tau_position = {entry.tau_sample, entry.ctx.timing.mu};
      if (!entry.flush) begin
        record.interp = measure.interp;
        record.phase_tau = entry.phase_tau;
        record.decision = decision;
        record.locked = locked;
        record.esn0 = entry_esn0;
        record.step.advance = loop_advance;
        record.step.fetch_offset = '0;
        record.step.need = StepWidth'(IssueSamples);
        record.seed.valid = seed_valid;
        record.seed.angle = seed_angle;
        record.early_load = early_load;
        record.level_restart = level_restart;
        record.ctx.timing.mu = loop_mu;
        record.ctx.timing.integrator = loop_integrator;
        record.ctx.carrier.phase = loop_phase[NcoWidth-1-:PhaseWidth];
        record.ctx.carrier.phase_fraction = loop_phase[PhaseFractionWidth-1:0];
        record.ctx.carrier.freq = loop_freq;
        record.ctx.carrier.locked = locked;
        record.ctx.carrier.uw_seen = entry.uw_found;
        record.ctx.carrier.symbol_count = (entry.ctx.carrier.symbol_count == SymbolCountMax) ?
            SymbolCountMax : entry.ctx.carrier.symbol_count + 1'b1;
        record.ctx.carrier.amplitude = amplitude;
        record.ctx.carrier.lock_energy = lock_energy;
        record.ctx.carrier.lock_metric = lock_metric;
        record.ctx.carrier.moment_count = moment_count;
        record.ctx.carrier.moment_abs = moment_abs;
        record.ctx.carrier.moment_square = moment_square;
        record.ctx.carrier.estimate_sum = estimate_sum;
        record.ctx.carrier.estimate_phase = estimate_phase;
        record.ctx.carrier.early = early;
        record.ctx.carrier.last_angle = last_angle;
        record.ctx.carrier.lag_sum = lag_sum;
        record.ctx.carrier.previous_half_i = previous_half_i;
        record.ctx.carrier.previous_sign_i = previous_sign_i;
        record.ctx.carrier.previous_sign_q = previous_sign_q;
        record.ctx.carrier.equalized_abs = equalized_abs;
        record.ctx.carrier.equalized_square = equalized_square;
        record.ctx.carrier.equalized_isi = equalized_isi;
        record.ctx.carrier.delayed = delayed;
        record.ctx.carrier.past_sign_i = past_sign_i;
        record.ctx.carrier.past_sign_q = past_sign_q;
        record.ctx.carrier.taps = taps;
        if (entry.uw_found) begin
          record.ctx.carrier.score.lock_activity = lock_activity;
        end else begin
          record.ctx.carrier.score.preamble.data_score = data_score;
          record.ctx.carrier.score.preamble.data_seen  = data_seen;
        end
        record.ctx.carrier.loaded = loaded;
        // A follow step restarts the amplitude on another carrier, and the preamble moments
        // with it
        record.ctx.carrier.preamble_moments = level_restart ? '0 : preamble_moments;
      end
      symbol.channel <= entry.channel;
      symbol.symbol  <= record;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      symbol.valid <= 1'b0;
    end else begin
      symbol.valid <= entry_pop;
    end
  end

endmodule
