// Released bits and burst markers, one byte per beat

module sw_vit_output
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter  int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    // Released bits from traceback
    input  logic     release_valid_i,
    output logic     release_ready_o,
    input  release_t release_i,

    // Markers and the head burst of a channel
    input  logic    [NumChannels-1:0] close_request_i,
    output logic    [ IndexWidth-1:0] lookup_channel_o,
    input  logic                      lookup_slot_i,
    input  header_t                   lookup_header_i,
    input  status_e                   lookup_status_i,
    input  logic                      lookup_first_i,
    output logic                      dequeue_valid_o,
    output logic    [ IndexWidth-1:0] dequeue_channel_o,

    // Decoded bytes
    output logic                     valid_o,
    input  logic                     ready_i,
    output logic    [IndexWidth-1:0] channel_o,
    output logic                     slot_o,
    output logic                     marker_o,
    output status_e                  status_o,
    output logic                     first_o,
    output logic                     last_o,
    output logic    [           7:0] data_o,
    output header_t                  header_o
);

  logic buffer_valid_q;
  logic [ReleaseBits-1:0] bits_q;
  logic [ReleaseByteWidth-1:0] remaining_q;
  logic first_q;
  logic last_q;
  logic close_valid;
  logic [IndexWidth-1:0] close_channel;
  logic load_release;
  logic load_close;
  logic accept;

  sw_vit_arbiter #(
      .Width(NumChannels)
  ) u_close_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (close_request_i),
      .advance_i    (load_close),
      .grant_valid_o(close_valid),
      .grant_index_o(close_channel)
  );

  assign release_ready_o = !buffer_valid_q;
  assign load_release = release_valid_i && !buffer_valid_q;
  assign load_close = close_valid && !release_valid_i && !buffer_valid_q;
  assign lookup_channel_o = release_valid_i ? release_i.channel[IndexWidth-1:0] : close_channel;
  assign accept = valid_o && ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
      remaining_q <= '0;
    end else if (load_release) begin
      buffer_valid_q <= 1'b1;
      remaining_q <= release_i.bytes;
    end else if (load_close) begin
      buffer_valid_q <= 1'b1;
      remaining_q <= ReleaseByteWidth'(1);
    end else if (accept) begin
      remaining_q <= remaining_q - 1'b1;
      if (remaining_q == ReleaseByteWidth'(1)) begin
        buffer_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_release || load_close) begin
      bits_q <= release_i.bits;
      channel_o <= lookup_channel_o;
      slot_o <= lookup_slot_i;
      header_o <= lookup_header_i;
      marker_o <= load_close;
      status_o <= load_close ? lookup_status_i : StatusOk;
      first_q <= load_close ? lookup_first_i : release_i.first;
      last_q <= load_close || release_i.last;
    end else if (accept) begin
      bits_q  <= bits_q << 8;
      first_q <= 1'b0;
    end
  end

  assign valid_o = buffer_valid_q;
  assign data_o = marker_o ? '0 : bits_q[ReleaseBits-1-:8];
  assign first_o = first_q;
  assign last_o = last_q && (remaining_q == ReleaseByteWidth'(1));
  assign dequeue_valid_o = accept && last_o;
  assign dequeue_channel_o = channel_o;

endmodule
