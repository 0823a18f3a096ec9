// Report formatter. It takes one finished burst at a time from the report queue, reads its
// descriptor, sends the four report beats and, for ok and rs_fail, streams the payload out of
// the RS payload slot. Slot words are requested against credits for a small data queue, so the
// decoder never has to hold read data back. A byte packer shifts each word's valid bytes behind
// the bytes already waiting, because k' is rarely a multiple of eight and codewords follow each
// other without a gap on the stream.

module sw_report_formatter #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned DataDepth = 4,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1,
    localparam int unsigned WordIndexWidth = $clog2(sw_pkg::SlotWordsPerCodeword),
    localparam int unsigned SlotAddrWidth = sw_pkg::DepthWidth + WordIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Report queue
    input  logic                                         queue_valid_i,
    output logic                                         queue_ready_o,
    input  logic            [ChannelIndexWidth-1:0]      queue_channel_i,
    input  logic                                         queue_slot_i,
    input  sw_pkg::status_e                              queue_status_i,
    input  logic            [ sw_pkg::MaxDepth-1:0][7:0] queue_corrected_i,

    // Descriptor read, data one cycle later
    output logic                                        descriptor_read_o,
    output logic                [ChannelIndexWidth-1:0] descriptor_channel_o,
    output logic                                        descriptor_slot_o,
    input  sw_pkg::descriptor_t                         descriptor_i,

    // Payload slot reads
    output logic                         read_valid_o,
    input  logic                         read_ready_i,
    output logic [ChannelIndexWidth-1:0] read_channel_o,
    output logic [    SlotAddrWidth-1:0] read_address_o,
    input  logic                         data_valid_i,
    input  logic [                 63:0] data_i,
    output logic                         release_valid_o,
    output logic [ChannelIndexWidth-1:0] release_channel_o,

    // Report stream
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic [ 7:0] m_axis_tkeep_o,
    output logic        m_axis_tlast_o,
    output logic        m_axis_tuser_o,

    // Report whose last beat has left
    output logic                                    done_valid_o,
    output logic            [ChannelIndexWidth-1:0] done_channel_o,
    output logic                                    done_slot_o,
    output sw_pkg::status_e                         done_status_o
);

  import sw_pkg::*;
  import sw_ctrl_pkg::*;

  localparam int unsigned CreditWidth = $clog2(DataDepth + 1);
  localparam int unsigned ByteCountWidth = 16;
  localparam int unsigned CarryBytes = BeatBytes - 1;

  typedef enum logic [2:0] {
    StateIdle,
    StateDescriptor,
    StateCapture,
    StateProduct,
    StateSum,
    StateHeader,
    StatePayload,
    StateFlush
  } state_e;

  typedef struct packed {
    beat_t beat;
    logic [ChannelIndexWidth-1:0] channel;
    logic slot;
    status_e status;
  } out_entry_t;

  state_e state;

  // Current report
  logic [ChannelIndexWidth-1:0] channel;
  logic slot;
  status_e status;
  logic [MaxDepth-1:0][7:0] corrected;
  descriptor_t descriptor;
  logic payload;
  logic header_known;
  logic [DepthWidth-1:0] depth_m1;
  logic [7:0] kprime;
  logic [7:0] kprime_m1;
  logic [3:0][ByteCountWidth-1:0] partial;
  logic [ByteCountWidth-1:0] byte_count;
  logic [WordIndexWidth-1:0] last_word;
  logic [3:0] tail_bytes;
  logic [$clog2(ReportBeats)-1:0] header_beat;

  // The outcome comes from the RS decoder, which also knows about rs_fail
  logic unused_descriptor_status;
  assign unused_descriptor_status = ^descriptor.status;

  assign depth_m1 = descriptor.header.depth_m1;
  assign kprime = descriptor.header.kprime;
  assign payload = (status == StatusOk) || (status == StatusRsFail);
  assign header_known = !((status == StatusTruncated) && !descriptor.header_ok);

  // Output queue
  out_entry_t out_in;
  out_entry_t out_head;
  logic out_push;
  logic out_ready;
  logic out_valid;
  logic [1:0] unused_out_count;

  sw_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(m_axis_tready_i),
      .out_data_o (out_head),
      .count_o    (unused_out_count)
  );

  assign m_axis_tvalid_o = rst_ni && out_valid;
  assign m_axis_tdata_o  = out_head.beat.data;
  // Side-band outputs are forced low without a beat, so they are known straight after reset
  assign m_axis_tkeep_o  = m_axis_tvalid_o ? out_head.beat.keep : '0;
  assign m_axis_tlast_o  = m_axis_tvalid_o && out_head.beat.last;
  assign m_axis_tuser_o  = m_axis_tvalid_o && out_head.beat.user;
  assign done_valid_o    = m_axis_tvalid_o && m_axis_tready_i && out_head.beat.last;
  assign done_channel_o  = out_head.channel;
  assign done_slot_o     = out_head.slot;
  assign done_status_o   = out_head.status;

  // Report beats
  logic [63:0] header_data;
  logic [DepthWidth:0] depth;

  assign depth = {1'b0, depth_m1} + 1'b1;

  always_comb begin
    header_data = '0;
    case (header_beat)
      2'd0: begin
        header_data[ChannelIndexWidth-1:0] = channel;
        header_data[9:8] = status;
        header_data[11:10] = descriptor.rotation;
        if (header_known) begin
          header_data[14:12] = descriptor.header.rate;
          header_data[15] = descriptor.header.rs_code;
          header_data[19:16] = 4'(depth);
          header_data[27:20] = kprime;
          header_data[44:28] = descriptor.header.spare;
        end
        if (payload) begin
          header_data[63:48] = byte_count;
        end
      end
      2'd1: header_data[ToaWidth-1:0] = descriptor.toa;
      2'd2: header_data[47:0] = {descriptor.esn0, descriptor.freq_hz};
      default: begin
        for (int c = 0; c < MaxDepth; c++) begin
          if (payload && (DepthWidth'(c) <= depth_m1)) begin
            header_data[8*c+:8] = corrected[c];
          end
        end
      end
    endcase
  end

  // Slot read requests
  logic issuing;
  logic issue_done;
  logic [DepthWidth-1:0] issue_codeword;
  logic [WordIndexWidth-1:0] issue_word;
  logic [CreditWidth-1:0] credit;
  logic read_fire;

  assign issuing = payload && !issue_done && ((state == StateHeader) || (state == StatePayload));
  assign read_valid_o = issuing && (credit != '0);
  assign read_channel_o = channel;
  assign read_address_o = {issue_codeword, issue_word};
  assign read_fire = read_valid_o && read_ready_i;

  // Data queue, never full because every request holds a credit
  logic data_valid;
  logic [63:0] data_word;
  logic data_pop;
  logic unused_data_ready;
  logic [CreditWidth-1:0] unused_data_count;

  sw_fifo #(
      .Width(64),
      .Depth(DataDepth)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_valid_i),
      .in_ready_o (unused_data_ready),
      .in_data_i  (data_i),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_word),
      .count_o    (unused_data_count)
  );

  // Byte packer
  logic [DepthWidth-1:0] take_codeword;
  logic [WordIndexWidth-1:0] take_word;
  logic take_last_word;
  logic final_word;
  logic [3:0] word_bytes;
  logic [63:0] word_masked;
  logic [CarryBytes*8-1:0] carry;
  logic [2:0] fill;
  logic [(BeatBytes+CarryBytes)*8-1:0] joined;
  logic [3:0] total;

  assign final_word = take_last_word && (take_codeword == depth_m1);
  assign word_bytes = take_last_word ? tail_bytes : 4'd8;
  assign data_pop = (state == StatePayload) && data_valid && out_ready;
  assign total = {1'b0, fill} + word_bytes;

  always_comb begin
    for (int b = 0; b < BeatBytes; b++) begin
      word_masked[8*b+:8] = (4'(b) < word_bytes) ? data_word[8*b+:8] : 8'h00;
    end
    joined = {{(BeatBytes * 8) {1'b0}}, carry} | ({{(CarryBytes * 8) {1'b0}}, word_masked} << {fill, 3'b000});
  end

  // Beat into the output queue
  always_comb begin
    out_push = 1'b0;
    out_in = '0;
    out_in.channel = channel;
    out_in.slot = slot;
    out_in.status = status;
    out_in.beat.keep = '1;
    case (state)
      StateHeader: begin
        out_push = 1'b1;
        out_in.beat.data = header_data;
        out_in.beat.user = 1'b1;
        out_in.beat.last = (header_beat == $bits(header_beat)'(ReportBeats - 1)) && !payload;
      end
      StatePayload: begin
        out_push = data_pop && (total >= 4'd8);
        out_in.beat.data = joined[63:0];
        out_in.beat.last = final_word && (total == 4'd8);
      end
      StateFlush: begin
        out_push = 1'b1;
        out_in.beat.data = {{8{1'b0}}, carry};
        out_in.beat.keep = ~(8'hFF << fill);
        out_in.beat.last = 1'b1;
      end
      default: ;
    endcase
    out_push = out_push && out_ready;
  end

  // Sequencing
  assign queue_ready_o = (state == StateIdle);
  assign descriptor_read_o = (state == StateDescriptor);
  assign descriptor_channel_o = channel;
  assign descriptor_slot_o = slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state           <= StateIdle;
      header_beat     <= '0;
      issue_done      <= 1'b0;
      issue_codeword  <= '0;
      issue_word      <= '0;
      credit          <= CreditWidth'(DataDepth);
      take_codeword   <= '0;
      take_word       <= '0;
      take_last_word  <= 1'b0;
      carry           <= '0;
      fill            <= '0;
      release_valid_o <= 1'b0;
    end else begin
      release_valid_o <= 1'b0;
      credit <= credit - CreditWidth'(read_fire) + CreditWidth'(data_pop);

      case (state)
        StateIdle: begin
          if (queue_valid_i) begin
            state <= StateDescriptor;
          end
        end
        StateDescriptor: state <= StateCapture;
        StateCapture:    state <= StateProduct;
        StateProduct:    state <= StateSum;
        StateSum: begin
          state          <= StateHeader;
          header_beat    <= '0;
          issue_done     <= 1'b0;
          issue_codeword <= '0;
          issue_word     <= '0;
          take_codeword  <= '0;
          take_word      <= '0;
          take_last_word <= (kprime_m1[7:3] == '0);
          carry          <= '0;
          fill           <= '0;
        end
        StateHeader: begin
          if (out_push) begin
            header_beat <= header_beat + 1'b1;
            if (header_beat == $bits(header_beat)'(ReportBeats - 1)) begin
              state <= payload ? StatePayload : StateIdle;
            end
          end
        end
        StatePayload: begin
          if (data_pop) begin
            if (total >= 4'd8) begin
              carry <= joined[BeatBytes*8+:CarryBytes*8];
              fill  <= 3'(total - 4'd8);
            end else begin
              carry <= joined[CarryBytes*8-1:0];
              fill  <= 3'(total);
            end
            // The last-word flag is kept registered to keep the compare out of the packer path
            if (take_last_word) begin
              take_word      <= '0;
              take_last_word <= (last_word == '0);
              take_codeword  <= take_codeword + 1'b1;
            end else begin
              take_word      <= take_word + 1'b1;
              take_last_word <= (take_word + 1'b1 == last_word);
            end
            if (final_word) begin
              if (total == 4'd8) begin
                state           <= StateIdle;
                release_valid_o <= 1'b1;
              end else begin
                state <= StateFlush;
              end
            end
          end
        end
        StateFlush: begin
          if (out_push) begin
            state           <= StateIdle;
            release_valid_o <= 1'b1;
          end
        end
        default:         state <= StateIdle;
      endcase

      if (read_fire) begin
        if (issue_word == last_word) begin
          issue_word <= '0;
          if (issue_codeword == depth_m1) begin
            issue_done <= 1'b1;
          end else begin
            issue_codeword <= issue_codeword + 1'b1;
          end
        end else begin
          issue_word <= issue_word + 1'b1;
        end
      end
    end
  end

  // Report fields, two registered stages for I k'
  always_ff @(posedge clk_i) begin
    if ((state == StateIdle) && queue_valid_i) begin
      channel   <= queue_channel_i;
      slot      <= queue_slot_i;
      status    <= queue_status_i;
      corrected <= queue_corrected_i;
    end
    if (state == StateCapture) begin
      descriptor <= descriptor_i;
    end
    if (state == StateProduct) begin
      kprime_m1  <= kprime - 1'b1;
      partial[0] <= ByteCountWidth'(kprime);
      for (int bit_index = 0; bit_index < DepthWidth; bit_index++) begin
        partial[bit_index+1] <= depth_m1[bit_index] ? (ByteCountWidth'(kprime) << bit_index) : '0;
      end
    end
    if (state == StateSum) begin
      byte_count <= partial[0] + partial[1] + partial[2] + partial[3];
      last_word  <= kprime_m1[7:3];
      tail_bytes <= {1'b0, kprime_m1[2:0]} + 1'b1;
    end
    release_channel_o <= channel;
  end

endmodule
