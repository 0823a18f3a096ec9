// Per-channel configuration and status registers. Enable is only set while the channel reads
// idle, and clearing it leaves the datapath to see a disable request until the channel is idle.

module sw_channel_regs #(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input  logic                                  write_i,
    input  logic                                  write_global_i,
    input  logic [         ChannelIndexWidth-1:0] write_channel_i,
    input  logic [sw_ctrl_pkg::RegIndexWidth-1:0] write_index_i,
    input  logic [    sw_ctrl_pkg::DataWidth-1:0] write_data_i,
    input  logic                                  read_i,
    input  logic                                  read_global_i,
    input  logic [         ChannelIndexWidth-1:0] read_channel_i,
    input  logic [sw_ctrl_pkg::RegIndexWidth-1:0] read_index_i,
    output logic [    sw_ctrl_pkg::DataWidth-1:0] read_data_o,

    // Configuration to the datapath
    output logic [           NumChannels-1:0] enable_o,
    output logic [  sw_pkg::SymRateWidth-1:0] sym_rate_o [NumChannels],
    output logic [                       1:0] uw_select_o[NumChannels],
    output logic [ sw_pkg::AcqRangeWidth-1:0] acq_range_o[NumChannels],
    output logic [sw_pkg::ThresholdWidth-1:0] threshold_o[NumChannels],

    // Channel status
    input sw_pkg::mode_e mode_i[NumChannels],
    input logic [NumChannels-1:0] active_window_i,
    input logic [NumChannels-1:0] next_window_i
);

  import sw_pkg::*;
  import sw_ctrl_pkg::*;

  logic [ThresholdWidth-1:0] threshold_q[NumChannels];

  // Configuration writes
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic selected;

    assign selected = write_i && !write_global_i && (write_channel_i == ChannelIndexWidth'(ch));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        enable_o[ch]    <= 1'b0;
        sym_rate_o[ch]  <= '0;
        uw_select_o[ch] <= '0;
        acq_range_o[ch] <= '0;
        threshold_q[ch] <= '0;
      end else if (selected) begin
        case (write_index_i)
          ChCfg: begin
            // A set is refused unless the channel is idle, a clear always goes through
            enable_o[ch] <= write_data_i[CfgEnableBit] && (enable_o[ch] || (mode_i[ch] == ModeIdle));
            uw_select_o[ch] <= write_data_i[CfgUwSelectLsb+:2];
            acq_range_o[ch] <= write_data_i[CfgAcqRangeLsb+:AcqRangeWidth];
          end
          ChSymRate:   sym_rate_o[ch] <= write_data_i[SymRateWidth-1:0];
          ChThreshold: threshold_q[ch] <= write_data_i[ThresholdWidth-1:0];
          default:     ;
        endcase
      end
    end

    // A threshold of 0 or 1 acts as 2, so that the long average of a noise-free channel never
    // detects on exact silence. Reads return the value written.
    assign threshold_o[ch] = (threshold_q[ch][ThresholdWidth-1:1] == '0) ?
        ThresholdWidth'(MinThreshold) : threshold_q[ch];
  end

  // Register reads
  logic [DataWidth-1:0] config_word;
  logic [DataWidth-1:0] status_word;
  mode_e mode;

  assign mode = mode_i[read_channel_i];

  always_comb begin
    config_word = '0;
    config_word[CfgEnableBit] = enable_o[read_channel_i];
    config_word[CfgUwSelectLsb+:2] = uw_select_o[read_channel_i];
    config_word[CfgAcqRangeLsb+:AcqRangeWidth] = acq_range_o[read_channel_i];

    status_word = '0;
    status_word[1:0] = mode;
    status_word[StatusDisablePendingBit] = !enable_o[read_channel_i] && (mode != ModeIdle);
    status_word[StatusActiveBit] = active_window_i[read_channel_i];
    status_word[StatusNextBit] = next_window_i[read_channel_i];
  end

  always_ff @(posedge clk_i) begin
    read_data_o <= '0;
    if (read_i && !read_global_i) begin
      case (read_index_i)
        ChCfg:       read_data_o <= config_word;
        ChSymRate:   read_data_o <= DataWidth'(sym_rate_o[read_channel_i]);
        ChThreshold: read_data_o <= DataWidth'(threshold_q[read_channel_i]);
        ChStatus:    read_data_o <= status_word;
        default:     read_data_o <= '0;
      endcase
    end
  end

endmodule
