// Add-compare-select engine shared by all channels. A job restores the channel's 64 path
// metrics (or starts from state 0), then runs one trellis step every four cycles on 16 lanes,
// ping-ponging between two metric banks. Soft symbols are depunctured into branch metrics one
// step ahead, decisions are written as one 64-bit survivor word per step, and the last step's
// metrics are saved and searched for the best state before traceback is requested.

module sw_vit_acs
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth = $clog2(NumChannels),
    localparam int unsigned SoftAddrWidth = IndexWidth + SoftRingAddrWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs
    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    // Soft ring read port
    output logic                      soft_read_o,
    output logic  [SoftAddrWidth-1:0] soft_address_o,
    input  soft_t                     soft_data_i,

    // Survivor write port
    output logic                         survivor_write_o,
    output logic                         survivor_header_o,
    output logic [       IndexWidth-1:0] survivor_channel_o,
    output logic [SurvivorAddrWidth-1:0] survivor_address_o,
    output logic [        NumStates-1:0] survivor_data_o,

    // Traceback request and job completion
    output logic       traceback_valid_o,
    input  logic       traceback_ready_i,
    output traceback_t traceback_o,
    output logic       job_end_valid_o,
    output job_end_t   job_end_o,

    // Engine status
    output logic                    active_o,
    output logic [ChannelWidth-1:0] active_channel_o,
    output logic                    active_header_o
);

  localparam int unsigned PrepCycles = 5;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned NumGroups = NumLanes / GroupSize;
  localparam int unsigned MetricWords = NumStates / NumLanes;
  localparam int unsigned MetricAddrWidth = IndexWidth + StepCycleWidth;

  typedef enum logic [1:0] {
    StateIdle,
    StatePrep,
    StateRun,
    StateFinish
  } engine_state_e;

  typedef struct packed {
    logic [MetricWidth-1:0] metric;
    logic [StateWidth-1:0]  state;
  } candidate_t;

  engine_state_e state_q;
  job_t job_q;
  logic [2:0] prep_q;
  logic [StepCycleWidth-1:0] cycle_q;
  logic [JobStepWidth-1:0] step_q;
  logic bank_q;
  logic last_step;
  logic step_end;
  logic load_branch;

  // Metric banks and context
  logic [MetricWidth-1:0] metric_q[2][NumStates];
  logic metric_read;
  logic [MetricAddrWidth-1:0] metric_read_address;
  logic [MetricWordWidth-1:0] metric_rdata;
  logic save_valid_q;
  logic [StepCycleWidth-1:0] save_index_q;
  logic [MetricWordWidth-1:0] save_word_q;

  // Lanes
  logic [MetricWidth-1:0] lane_metric[NumLanes];
  logic [NumLanes-1:0] lane_decision;
  logic [NumStates-NumLanes-1:0] decision_q;

  // Feeder
  soft_t current_q;
  soft_t next_q;
  logic half_q;
  logic [2:0] phase_q;
  logic [PointerWidth-1:0] pointer_q;
  logic refill_q;
  logic capture_q;
  logic [BranchWidth-1:0] branch_q[4];
  logic [1:0] keep;
  logic [1:0] position;

  // Best state search
  logic tree_valid_q;
  candidate_t group_q[NumGroups];
  logic group_valid_q;
  logic group_first_q;
  logic group_last_q;
  candidate_t pair_q;
  logic pair_valid_q;
  logic pair_first_q;
  logic pair_last_q;
  candidate_t best_q;
  logic best_done_q;

  assign last_step = (step_q == job_q.steps - 1'b1);
  assign step_end = (state_q == StateRun) && (cycle_q == StepCycleWidth'(CyclesPerStep - 1));
  assign load_branch = ((state_q == StatePrep) && (prep_q == 3'(PrepCycles - 1))) ||
      (step_end && !last_step);
  assign job_ready_o = (state_q == StateIdle);

  // Sequencing
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      prep_q  <= '0;
      cycle_q <= '0;
      step_q  <= '0;
      bank_q  <= 1'b0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (job_valid_i) begin
            state_q <= StatePrep;
            prep_q  <= '0;
          end
        end
        StatePrep: begin
          prep_q <= prep_q + 1'b1;
          if (prep_q == 3'(PrepCycles - 1)) begin
            state_q <= StateRun;
            cycle_q <= '0;
            step_q  <= '0;
          end
        end
        StateRun: begin
          cycle_q <= cycle_q + 1'b1;
          if (step_end) begin
            bank_q <= !bank_q;
            step_q <= step_q + 1'b1;
            if (last_step) begin
              state_q <= StateFinish;
            end
          end
        end
        default: begin
          if (job_end_valid_o) begin
            state_q <= StateIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      job_q <= job_i;
    end
  end

  // Soft symbol fetch
  always_comb begin
    soft_read_o = 1'b0;
    soft_address_o = {job_q.channel[IndexWidth-1:0], job_q.symbol_pointer[SoftRingAddrWidth-1:0]};
    if (state_q == StatePrep && prep_q == 3'd0) begin
      soft_read_o = 1'b1;
    end else if (state_q == StatePrep && prep_q == 3'd1) begin
      soft_read_o = 1'b1;
      soft_address_o[SoftRingAddrWidth-1:0] = job_q.symbol_pointer[SoftRingAddrWidth-1:0] + 1'b1;
    end else if (refill_q) begin
      soft_read_o = 1'b1;
      soft_address_o[SoftRingAddrWidth-1:0] = pointer_q[SoftRingAddrWidth-1:0] + 1'b1;
    end
  end

  // Depuncturing and branch metrics, one step ahead of the lanes
  assign keep = puncture_keep(job_q.rate, phase_q);
  assign position = 2'(half_q) + 2'(keep[1]) + 2'(keep[0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refill_q  <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      refill_q  <= load_branch && position[1];
      capture_q <= refill_q || ((state_q == StatePrep) && (prep_q == 3'd1));
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [SoftWidth-1:0] first_bit;
    logic signed [SoftWidth-1:0] second_bit;
    logic signed [SoftWidth-1:0] soft_y;
    logic [1:0][BranchWidth-1:0] cost_x;
    logic [1:0][BranchWidth-1:0] cost_y;

    if (state_q == StatePrep && prep_q == 3'd0) begin
      pointer_q <= job_q.symbol_pointer;
      half_q <= job_q.half;
      phase_q <= job_q.phase;
    end
    if (state_q == StatePrep && prep_q == 3'd1) begin
      current_q <= soft_data_i;
    end else if (capture_q) begin
      next_q <= soft_data_i;
    end

    if (load_branch) begin
      first_bit = half_q ? current_q.q : current_q.i;
      second_bit = half_q ? next_q.i : current_q.q;
      soft_y = (keep == 2'b11) ? second_bit : first_bit;
      cost_x = soft_cost(first_bit, keep[1]);
      cost_y = soft_cost(soft_y, keep[0]);
      for (int unsigned label = 0; label < 4; label++) begin
        branch_q[label] <= cost_x[label[1]] + cost_y[label[0]];
      end

      half_q <= position[0];
      if (position[1]) begin
        current_q <= next_q;
        pointer_q <= pointer_q + 1'b1;
      end
      phase_q <= (phase_q == puncture_period(job_q.rate) - 1'b1) ? '0 : phase_q + 1'b1;
    end
  end

  // Cost of a soft value against a sent 0 and a sent 1, zero for a punctured bit
  function automatic logic [1:0][BranchWidth-1:0] soft_cost(logic signed [SoftWidth-1:0] level,
                                                            logic kept);
    logic signed [BranchWidth-1:0] value;
    logic [1:0][BranchWidth-1:0] cost;
    value   = (level == {1'b1, {(SoftWidth - 1) {1'b0}}}) ? -BranchWidth'(7) : BranchWidth'(level);
    cost[0] = kept ? BranchWidth'(BranchWidth'(7) - value) : '0;
    cost[1] = kept ? BranchWidth'(BranchWidth'(7) + value) : '0;
    return cost;
  endfunction

  // Add-compare-select lanes, state 16k+l on lane l in cycle k
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [ StateWidth-1:0] upper;
    logic [ StateWidth-1:0] lower;
    logic [MetricWidth-1:0] candidate_upper;
    logic [MetricWidth-1:0] candidate_lower;

    assign upper = {1'b0, cycle_q, 3'(lane >> 1)};
    assign lower = {1'b1, cycle_q, 3'(lane >> 1)};
    assign candidate_upper = metric_q[bank_q][upper] + MetricWidth'(branch_q[branch_label(
        upper, 1'(lane%2)
    )]);
    assign candidate_lower = metric_q[bank_q][lower] + MetricWidth'(branch_q[branch_label(
        lower, 1'(lane%2)
    )]);
    assign lane_decision[lane] = metric_less(candidate_lower, candidate_upper);
    assign lane_metric[lane] = lane_decision[lane] ? candidate_lower : candidate_upper;
  end

  // Metric banks
  always_ff @(posedge clk_i) begin
    if (state_q == StatePrep && prep_q == 3'd1 && !job_q.restore) begin
      for (int unsigned state = 0; state < NumStates; state++) begin
        metric_q[bank_q][state] <= (state == 0) ? '0 : InitialMetric;
      end
    end
    if (state_q == StatePrep && prep_q != 3'd0 && job_q.restore) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        metric_q[bank_q][{
          prep_q[1:0]-2'd1, 4'(lane)
        }] <= metric_rdata[lane*MetricWidth+:MetricWidth];
      end
    end
    if (state_q == StateRun) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        metric_q[!bank_q][{cycle_q, 4'(lane)}] <= lane_metric[lane];
      end
    end
  end

  // Metric context, restored in prep and saved from the last step
  assign metric_read = (state_q == StatePrep) && (prep_q < 3'(MetricWords)) && job_q.restore;
  assign metric_read_address = {job_q.channel[IndexWidth-1:0], prep_q[StepCycleWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      save_valid_q <= 1'b0;
      tree_valid_q <= 1'b0;
    end else begin
      save_valid_q <= (state_q == StateRun) && last_step && job_q.save;
      tree_valid_q <= (state_q == StateRun) && last_step && job_q.from_best;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StateRun && last_step) begin
      save_index_q <= cycle_q;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        save_word_q[lane*MetricWidth+:MetricWidth] <= lane_metric[lane];
      end
    end
  end

  sw_ram_1r1w #(
      .Depth(NumChannels * MetricWords),
      .Width(MetricWordWidth)
  ) u_metric_context (
      .clk_i          (clk_i),
      .read_i         (metric_read),
      .read_address_i (metric_read_address),
      .rdata_o        (metric_rdata),
      .write_i        (save_valid_q),
      .write_address_i({job_q.channel[IndexWidth-1:0], save_index_q}),
      .wdata_i        (save_word_q)
  );

  // Survivor words
  always_ff @(posedge clk_i) begin
    if (state_q == StateRun) begin
      if (step_end) begin
        survivor_data_o <= {lane_decision, decision_q};
        survivor_address_o <= job_q.is_header ? {job_q.region, step_q} :
            job_q.step_base + SurvivorAddrWidth'(step_q);
      end else begin
        decision_q[{cycle_q, 4'b0000}+:NumLanes] <= lane_decision;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      survivor_write_o <= 1'b0;
    end else begin
      survivor_write_o <= step_end;
    end
  end

  assign survivor_header_o  = job_q.is_header;
  assign survivor_channel_o = job_q.channel[IndexWidth-1:0];

  // Best state of the last step, two compare levels per cycle
  function automatic candidate_t better(candidate_t a, candidate_t b);
    return metric_less(b.metric, a.metric) ? b : a;
  endfunction

  always_ff @(posedge clk_i) begin
    candidate_t first_level[2];
    candidate_t lane_candidate[GroupSize];
    if (tree_valid_q) begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        for (int unsigned member = 0; member < GroupSize; member++) begin
          lane_candidate[member].metric =
              save_word_q[(group*GroupSize+member)*MetricWidth+:MetricWidth];
          lane_candidate[member].state = {save_index_q, 4'(group * GroupSize + member)};
        end
        first_level[0] = better(lane_candidate[0], lane_candidate[1]);
        first_level[1] = better(lane_candidate[2], lane_candidate[3]);
        group_q[group] <= better(first_level[0], first_level[1]);
      end
    end
    if (group_valid_q) begin
      pair_q <= better(better(group_q[0], group_q[1]), better(group_q[2], group_q[3]));
    end
    if (pair_valid_q) begin
      best_q <= (pair_first_q || metric_less(pair_q.metric, best_q.metric)) ? pair_q : best_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
      pair_valid_q  <= 1'b0;
      pair_first_q  <= 1'b0;
      pair_last_q   <= 1'b0;
      best_done_q   <= 1'b0;
    end else begin
      group_valid_q <= tree_valid_q;
      group_first_q <= (save_index_q == '0);
      group_last_q  <= (save_index_q == StepCycleWidth'(CyclesPerStep - 1));
      pair_valid_q  <= group_valid_q;
      pair_first_q  <= group_first_q;
      pair_last_q   <= group_last_q;
      if (state_q == StatePrep) begin
        best_done_q <= 1'b0;
      end else if (pair_valid_q && pair_last_q) begin
        best_done_q <= 1'b1;
      end
    end
  end

  // Hand over to traceback
  always_comb begin
    logic ready;
    ready = (state_q == StateFinish) && (best_done_q || !job_q.from_best);
    traceback_valid_o = ready && job_q.traceback;
    job_end_valid_o = ready && (!job_q.traceback || traceback_ready_i);
  end

  always_comb begin
    traceback_o = '0;
    traceback_o.channel = job_q.channel;
    traceback_o.is_header = job_q.is_header;
    traceback_o.region = job_q.region;
    traceback_o.start_address = job_q.is_header ?
        {job_q.region, JobStepWidth'(job_q.steps - 1'b1)} :
        job_q.step_base + SurvivorAddrWidth'(job_q.steps - 1'b1);
    traceback_o.length = job_q.traceback_length;
    traceback_o.skip = job_q.traceback_skip;
    traceback_o.start_state = job_q.from_best ? best_q.state : '0;
    traceback_o.first_release = job_q.first_release;
    traceback_o.final_job = job_q.final_job;
  end

  always_comb begin
    job_end_o = '0;
    job_end_o.channel = job_q.channel;
    job_end_o.is_header = job_q.is_header;
    job_end_o.traceback = job_q.traceback;
    job_end_o.symbol_pointer = pointer_q;
    job_end_o.half = half_q;
    job_end_o.phase = phase_q;
    job_end_o.steps = job_q.steps;
  end

  assign active_o = (state_q != StateIdle);
  assign active_channel_o = job_q.channel;
  assign active_header_o = job_q.is_header;

endmodule
