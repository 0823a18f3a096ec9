// Applies a decoded codeword's corrections to its payload slot words and collects the per-codeword
// outcome of each burst. Every fix word is a read-modify-write of one slot word, one per cycle.
// The slot read always goes ahead, so the input stage yields the write port two cycles later.

module sw_rs_writeback
  import sw_pkg::CodewordFailed;
  import sw_rs_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8,
    localparam int unsigned ChannelBits = $clog2(NumChannels),
    localparam int unsigned DepthBits = $clog2(MaxDepth),
    localparam int unsigned SlotAddrBits = ChannelBits + DepthBits + WordIndexWidth
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                decision_valid_i,
    output logic                                decision_take_o,
    input  logic                                decision_buffer_i,
    input  logic          [  FixIndexWidth-1:0] decision_fixes_i,
    input  logic                                decision_success_i,
    input  logic          [    LengthWidth-1:0] decision_count_i,
    input  codeword_tag_t                       decision_tag_i,
    output logic                                fix_read_o,
    output logic          [FixAddressWidth-1:0] fix_read_address_o,
    input  logic          [       FixWidth-1:0] fix_read_data_i,
    output logic                                slot_read_o,
    output logic          [   SlotAddrBits-1:0] slot_read_address_o,
    input  logic          [      WordWidth-1:0] slot_read_data_i,
    output logic                                slot_write_o,
    output logic          [   SlotAddrBits-1:0] slot_write_address_o,
    output logic          [      WordWidth-1:0] slot_write_data_o,
    output logic          [                1:0] buffer_release_o,
    output logic                                result_valid_o,
    input  logic                                result_take_i,
    output burst_result_t                       result_o
);

  logic busy_q;
  logic buffer_q;
  logic [FixIndexWidth-1:0] fixes_q;
  logic [FixIndexWidth-1:0] index_q;
  logic success_q;
  logic [LengthWidth-1:0] count_q;
  // k' and t are not needed after the Chien search
  /* verilator lint_off UNUSEDSIGNAL */
  codeword_tag_t tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordIndexWidth-1:0] fix_word;
  logic [WordWidth-1:0] fix_pattern;

  assign {fix_word, fix_pattern} = fix_read_data_i;

  // Correction pipeline: fix read, slot read, merge, slot write
  logic read_valid_q;
  logic merge_valid_q;
  logic [SlotAddrBits-1:0] merge_address_q;
  logic [WordWidth-1:0] merge_pattern_q;
  logic write_valid_q;
  logic [SlotAddrBits-1:0] write_address_q;
  logic [WordWidth-1:0] write_data_q;
  logic [SlotAddrBits-1:0] slot_address;
  logic draining;
  logic complete;

  assign fix_read_o = busy_q && success_q && (index_q != fixes_q);
  assign fix_read_address_o = {buffer_q, index_q[FixAddressWidth-2:0]};
  assign slot_address = {tag_q.channel[ChannelBits-1:0], tag_q.codeword[DepthBits-1:0], fix_word};
  assign slot_read_o = read_valid_q;
  assign slot_read_address_o = slot_address;
  assign draining = read_valid_q || merge_valid_q || write_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      merge_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= fix_read_o;
      merge_valid_q <= read_valid_q;
      write_valid_q <= merge_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    merge_address_q <= slot_address;
    merge_pattern_q <= fix_pattern;
    write_address_q <= merge_address_q;
    write_data_q <= slot_read_data_i ^ merge_pattern_q;
  end

  assign slot_write_o = write_valid_q;
  assign slot_write_address_o = write_address_q;
  assign slot_write_data_o = write_data_q;

  // Burst outcome
  logic result_valid_q;
  burst_result_t result_q;
  logic [sw_pkg::MaxDepth-1:0][7:0] corrected_q;
  logic failed_q;
  logic [sw_pkg::MaxDepth-1:0][7:0] corrected;
  logic failed;

  assign complete = busy_q && (!success_q || index_q == fixes_q) && !draining &&
      !(tag_q.last && result_valid_q);
  assign decision_take_o = !busy_q && decision_valid_i;

  always_comb begin
    corrected = (tag_q.codeword == '0) ? '0 : corrected_q;
    failed = (tag_q.codeword != '0) && failed_q;
    corrected[tag_q.codeword] = success_q ? 8'(count_q) : CodewordFailed;
    failed = failed || !success_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      index_q <= '0;
      result_valid_q <= 1'b0;
      buffer_release_o <= '0;
    end else begin
      buffer_release_o <= '0;
      if (decision_take_o) begin
        busy_q  <= 1'b1;
        index_q <= '0;
      end
      if (fix_read_o) begin
        index_q <= index_q + 1'b1;
      end
      if (result_valid_q && result_take_i) begin
        result_valid_q <= 1'b0;
      end
      if (complete) begin
        busy_q <= 1'b0;
        buffer_release_o[buffer_q] <= 1'b1;
        if (tag_q.last) begin
          result_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_take_o) begin
      buffer_q <= decision_buffer_i;
      fixes_q <= decision_fixes_i;
      success_q <= decision_success_i;
      count_q <= decision_count_i;
      tag_q <= decision_tag_i;
    end
    if (complete) begin
      corrected_q <= corrected;
      failed_q <= failed;
      if (tag_q.last) begin
        result_q <= '{
            channel: tag_q.channel,
            slot: tag_q.slot,
            failed: failed,
            corrected: corrected
        };
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

endmodule
