// Finished bursts waiting for the formatter, in the order the RS decoder completed them

module sw_report_queue #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned Depth = 8,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                         in_valid_i,
    output logic                                         in_ready_o,
    input  logic            [ChannelIndexWidth-1:0]      in_channel_i,
    input  logic                                         in_slot_i,
    input  sw_pkg::status_e                              in_status_i,
    input  logic            [ sw_pkg::MaxDepth-1:0][7:0] in_corrected_i,

    output logic                                         out_valid_o,
    input  logic                                         out_ready_i,
    output logic            [ChannelIndexWidth-1:0]      out_channel_o,
    output logic                                         out_slot_o,
    output sw_pkg::status_e                              out_status_o,
    output logic            [ sw_pkg::MaxDepth-1:0][7:0] out_corrected_o
);

  import sw_pkg::*;

  typedef struct packed {
    logic [ChannelIndexWidth-1:0] channel;
    logic slot;
    status_e status;
    logic [MaxDepth-1:0][7:0] corrected;
  } entry_t;

  entry_t in_entry;
  entry_t out_entry;
  logic fifo_ready;
  logic fifo_valid;
  logic [$clog2(Depth+1)-1:0] unused_count;

  assign in_entry = '{
          channel: in_channel_i,
          slot: in_slot_i,
          status: in_status_i,
          corrected: in_corrected_i
      };

  sw_fifo #(
      .Width($bits(entry_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i && rst_ni),
      .in_ready_o (fifo_ready),
      .in_data_i  (in_entry),
      .out_valid_o(fifo_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_entry),
      .count_o    (unused_count)
  );

  assign in_ready_o      = rst_ni && fifo_ready;
  assign out_valid_o     = rst_ni && fifo_valid;
  assign out_channel_o   = out_entry.channel;
  assign out_slot_o      = out_entry.slot;
  assign out_status_o    = out_entry.status;
  assign out_corrected_o = out_entry.corrected;

endmodule
