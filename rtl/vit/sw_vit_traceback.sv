// Traceback engine. It walks one survivor word per cycle back from the start state, drops
// the first skip steps and collects the rest into a release register, earliest bit on top.
// Header results go straight to the channel's result register, payload bits to the output.

module sw_vit_traceback
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter  int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input  logic       request_valid_i,
    output logic       request_ready_o,
    input  traceback_t request_i,

    // Survivor read port
    output logic                         read_o,
    output logic                         read_header_o,
    output logic [       IndexWidth-1:0] read_channel_o,
    output logic [SurvivorAddrWidth-1:0] read_address_o,
    input  logic [        NumStates-1:0] rdata_i,

    // Results
    output logic                          done_valid_o,
    output logic     [  ChannelWidth-1:0] done_channel_o,
    output logic                          done_header_o,
    output logic                          done_region_o,
    output logic     [HeaderInfoBits-1:0] done_bits_o,
    output logic                          release_valid_o,
    input  logic                          release_ready_i,
    output release_t                      release_o,

    // Engine status
    output logic                    active_o,
    output logic [ChannelWidth-1:0] active_channel_o,
    output logic                    active_header_o
);

  localparam int unsigned ReadLatency = 2;

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateDeliver
  } trace_state_e;

  trace_state_e state_q;
  traceback_t request_q;
  logic [7:0] issued_q;
  logic [7:0] processed_q;
  logic [ReadLatency-1:0] pending_q;
  logic [StateWidth-1:0] trellis_state_q;
  logic [ReleaseBits-1:0] collected_q;
  logic issue;
  logic trace_step;
  logic [7:0] release_count;

  assign request_ready_o = (state_q == StateIdle);
  assign issue = (state_q == StateRun) && (issued_q != request_q.length);
  assign trace_step = pending_q[ReadLatency-1];
  assign release_count = request_q.length - 8'(request_q.skip);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= StateIdle;
      issued_q  <= '0;
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[ReadLatency-2:0], issue};
      case (state_q)
        StateIdle: begin
          issued_q <= '0;
          if (request_valid_i) begin
            state_q <= StateRun;
          end
        end
        StateRun: begin
          if (issue) begin
            issued_q <= issued_q + 1'b1;
          end
          if (trace_step && (processed_q == request_q.length - 1'b1)) begin
            state_q <= StateDeliver;
          end
        end
        default: begin
          if (request_q.is_header || release_ready_i) begin
            state_q <= StateIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_valid_i && request_ready_o) begin
      request_q   <= request_i;
      processed_q <= '0;
    end else if (state_q == StateRun && issued_q == '0) begin
      trellis_state_q <= request_q.start_state;
    end else if (trace_step) begin
      processed_q <= processed_q + 1'b1;
      trellis_state_q <= {rdata_i[trellis_state_q], trellis_state_q[StateWidth-1:1]};
      if (processed_q >= 8'(request_q.skip)) begin
        collected_q <= {trellis_state_q[0], collected_q[ReleaseBits-1:1]};
      end
    end
  end

  // Survivor reads, newest step first
  assign read_o = issue;
  assign read_header_o = request_q.is_header;
  assign read_channel_o = request_q.channel[IndexWidth-1:0];
  assign read_address_o = request_q.is_header ?
      {request_q.region, 6'(request_q.start_address) - 6'(issued_q)} :
      request_q.start_address - SurvivorAddrWidth'(issued_q);

  // Delivery
  assign done_valid_o = (state_q == StateDeliver) && (request_q.is_header || release_ready_i);
  assign done_channel_o = request_q.channel;
  assign done_header_o = request_q.is_header;
  assign done_region_o = request_q.region;
  assign done_bits_o = collected_q[ReleaseBits-1-:HeaderInfoBits];

  assign release_valid_o = (state_q == StateDeliver) && !request_q.is_header;
  assign release_o.channel = request_q.channel;
  assign release_o.bits = collected_q;
  assign release_o.bytes = ReleaseByteWidth'(release_count >> 3);
  assign release_o.first = request_q.first_release;
  assign release_o.last = request_q.final_job;

  assign active_o = (state_q != StateIdle);
  assign active_channel_o = request_q.channel;
  assign active_header_o = request_q.is_header;

endmodule
