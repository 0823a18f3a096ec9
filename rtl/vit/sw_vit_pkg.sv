// Viterbi decoder widths, job records and constant tables

package sw_vit_pkg;
  import sw_pkg::*;

  // Trellis engine
  localparam int unsigned MetricWidth = 10;
  localparam int unsigned NumLanes = 16;
  localparam int unsigned CyclesPerStep = NumStates / NumLanes;
  localparam int unsigned StepCycleWidth = $clog2(CyclesPerStep);
  // Start penalty of every state but 0, kept small so the spread stays inside the modulo range
  localparam logic [MetricWidth-1:0] InitialMetric = MetricWidth'(256);
  localparam int unsigned BranchWidth = 5;
  localparam int unsigned StateWidth = $clog2(NumStates);

  // Jobs and survivor ring
  localparam int unsigned JobSteps = 32;
  localparam int unsigned SurvivorSteps = 128;
  localparam int unsigned SurvivorAddrWidth = $clog2(SurvivorSteps);
  localparam int unsigned TracebackDepth = 96;
  localparam int unsigned StepCountWidth = 14;
  localparam int unsigned JobStepWidth = 6;
  localparam int unsigned HeaderRegionSteps = 64;
  localparam int unsigned ReleaseBits = 128;
  localparam int unsigned ReleaseByteWidth = 4;
  localparam int unsigned PointerWidth = SoftRingAddrWidth + 1;
  localparam int unsigned MetricWordWidth = NumLanes * MetricWidth;

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic is_header;
    logic region;
    rate_e rate;
    logic [PointerWidth-1:0] symbol_pointer;
    logic half;
    logic [2:0] phase;
    logic [JobStepWidth-1:0] steps;
    logic [SurvivorAddrWidth-1:0] step_base;
    logic restore;
    logic save;
    logic traceback;
    logic from_best;
    logic final_job;
    logic [7:0] traceback_length;
    logic [6:0] traceback_skip;
    logic first_release;
  } job_t;

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic is_header;
    logic region;
    logic [SurvivorAddrWidth-1:0] start_address;
    logic [7:0] length;
    logic [6:0] skip;
    logic [StateWidth-1:0] start_state;
    logic first_release;
    logic final_job;
  } traceback_t;

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic is_header;
    logic traceback;
    logic [PointerWidth-1:0] symbol_pointer;
    logic half;
    logic [2:0] phase;
    logic [JobStepWidth-1:0] steps;
  } job_end_t;

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [ReleaseBits-1:0] bits;
    logic [ReleaseByteWidth-1:0] bytes;
    logic first;
    logic last;
  } release_t;

  // Puncture period and kept bits, column 0 first
  function automatic logic [2:0] puncture_period(rate_e rate);
    case (rate)
      Rate2_3: return 3'd2;
      Rate3_4: return 3'd3;
      Rate5_6: return 3'd5;
      Rate7_8: return 3'd7;
      default: return 3'd1;
    endcase
  endfunction

  function automatic logic [1:0] puncture_keep(rate_e rate, logic [2:0] phase);
    logic [6:0] keep_x;
    logic [6:0] keep_y;
    case (rate)
      Rate2_3: begin
        keep_x = 7'b0000001;
        keep_y = 7'b0000011;
      end
      Rate3_4: begin
        keep_x = 7'b0000101;
        keep_y = 7'b0000011;
      end
      Rate5_6: begin
        keep_x = 7'b0010101;
        keep_y = 7'b0001011;
      end
      Rate7_8: begin
        keep_x = 7'b1010001;
        keep_y = 7'b0101111;
      end
      default: begin
        keep_x = 7'b0000001;
        keep_y = 7'b0000001;
      end
    endcase
    return {keep_x[phase], keep_y[phase]};
  endfunction

  // Symbols a 32-step job can need from any phase, with an odd coded bit pending
  function automatic logic [5:0] job_symbols(rate_e rate);
    case (rate)
      Rate2_3: return 6'd25;
      Rate3_4: return 6'd22;
      Rate5_6: return 6'd20;
      Rate7_8: return 6'd19;
      default: return 6'd33;
    endcase
  endfunction

  // Coded pair {X, Y} on the branch from state into state {state[4:0], bit}
  function automatic logic [1:0] branch_label(logic [StateWidth-1:0] state, logic bit_in);
    logic [ConstraintLength-1:0] taps;
    taps = {bit_in, state[0], state[1], state[2], state[3], state[4], state[5]};
    return {^(taps & GenX), ^(taps & GenY)};
  endfunction

  // Modulo metric order, valid while the metric spread stays below half the range
  function automatic logic metric_less(logic [MetricWidth-1:0] a, logic [MetricWidth-1:0] b);
    logic [MetricWidth-1:0] difference;
    difference = a - b;
    return difference[MetricWidth-1];
  endfunction

endpackage
