// Reed-Solomon input stage. Every byte is routed to codeword j mod I at position j div I by
// per-channel wrapping counters, and updates that codeword's syndromes by Horner's rule in a
// read-modify-write of its row in the syndrome RAM. The row also stages data bytes, which go to the
// payload slot eight at a time. Finished bursts and markers are queued for decoding and reporting.

module sw_rs_syndrome
  import sw_pkg::ChannelWidth;
  import sw_pkg::DepthWidth;
  import sw_pkg::status_e;
  import sw_rs_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8,
    localparam int unsigned ChannelBits = $clog2(NumChannels),
    localparam int unsigned DepthBits = $clog2(MaxDepth),
    localparam int unsigned RowBits = ChannelBits + DepthBits,
    localparam int unsigned SlotAddrBits = RowBits + WordIndexWidth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            in_valid_i,
    output logic                            in_ready_o,
    input  logic         [ ChannelBits-1:0] in_channel_i,
    input  logic                            in_slot_i,
    input  logic                            in_marker_i,
    input  status_e                         in_status_i,
    input  logic                            in_first_i,
    input  logic                            in_last_i,
    input  logic         [             7:0] in_data_i,
    input  logic                            in_t8_i,
    input  logic         [             7:0] in_kprime_i,
    // The header field is sized for the largest build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  DepthWidth-1:0] in_depth_m1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [ NumChannels-1:0] slot_free_o,
    input  logic                            release_valid_i,
    input  logic         [ ChannelBits-1:0] release_channel_i,
    input  logic                            fetch_i,
    input  logic         [     RowBits-1:0] fetch_row_i,
    output logic         [SyndromeBits-1:0] fetch_syndromes_o,
    input  logic                            correction_read_i,
    output logic                            slot_write_o,
    output logic         [SlotAddrBits-1:0] slot_write_address_o,
    output logic         [   WordWidth-1:0] slot_write_data_o,
    input  logic                            job_room_i,
    output logic                            job_push_o,
    output decode_job_t                     job_o,
    input  logic                            order_room_i,
    output logic                            order_push_o,
    output order_entry_t                    order_o
);

  localparam int unsigned NumRows = 1 << RowBits;
  localparam int unsigned RowWidth = SyndromeBits + WordWidth;
  localparam int unsigned InputDepth = 2;

  typedef struct packed {
    logic [ChannelBits-1:0] channel;
    logic slot;
    logic marker;
    status_e status;
    logic first;
    logic last;
    logic [7:0] data;
    logic t8;
    logic [7:0] kprime;
    logic [DepthBits-1:0] depth_m1;
  } beat_t;

  typedef struct packed {
    logic [WordWidth-1:0] staging;
    logic [NumSyndromes-1:0][GfWidth-1:0] syndromes;
  } row_t;

  // Multiplying by a constant is a fixed XOR network, so a Horner step fits in one cycle
  gf_matrix_t horner_matrix[NumSyndromes];
  for (genvar i = 0; i < NumSyndromes; i++) begin : g_horner_matrix
    assign horner_matrix[i] = gf_matrix(gf_alpha_pow(i));
  end

  // Input buffer
  beat_t in_beat;
  beat_t head;
  logic  head_valid;
  logic  input_ready;
  logic  issue;

  assign in_ready_o = input_ready && rst_ni;

  assign in_beat = '{
          channel: in_channel_i,
          slot: in_slot_i,
          marker: in_marker_i,
          status: in_status_i,
          first: in_first_i,
          last: in_last_i,
          data: in_data_i,
          t8: in_t8_i,
          kprime: in_kprime_i,
          depth_m1: in_depth_m1_i[DepthBits-1:0]
      };

  sw_fifo #(
      .Width($bits(beat_t)),
      .Depth(InputDepth)
  ) u_input_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (input_ready),
      .in_data_i  (in_beat),
      .out_valid_o(head_valid),
      .out_ready_i(issue),
      .out_data_o (head),
      // The fill level is not needed, the FIFO's own ready paces the input
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Channel state
  logic [NumChannels-1:0] receiving_q;
  logic [NumChannels-1:0][7:0] position_q;
  logic [NumChannels-1:0][DepthBits-1:0] codeword_q;
  logic [NumChannels-1:0][DepthBits-1:0] depth_m1_q;
  logic [NumChannels-1:0][7:0] kprime_q;
  logic [NumChannels-1:0][7:0] last_position_q;
  logic [NumChannels-1:0] t8_q;
  logic [NumChannels-1:0] slot_q;
  logic [NumChannels-1:0] slot_free_q;

  // Head beat against its channel
  logic start;
  logic is_byte;
  logic abort;
  logic [7:0] position;
  logic [7:0] next_position;
  logic [DepthBits-1:0] codeword;
  logic [DepthBits-1:0] depth_m1;
  logic [7:0] kprime;
  logic [7:0] last_position;
  logic t8;
  logic slot;
  logic codeword_wrap;
  logic burst_end;
  logic is_data;
  logic word_end;
  logic pushes_order;
  logic pushes_job;
  logic stall;

  assign is_byte = !head.marker;
  assign start = is_byte && head.first;
  assign abort = head.marker && receiving_q[head.channel];
  assign position = start ? 8'd0 : position_q[head.channel];
  assign codeword = start ? '0 : codeword_q[head.channel];
  assign depth_m1 = start ? head.depth_m1 : depth_m1_q[head.channel];
  assign kprime = start ? head.kprime : kprime_q[head.channel];
  assign t8 = start ? head.t8 : t8_q[head.channel];
  assign slot = start ? head.slot : slot_q[head.channel];
  assign last_position = start ? head.kprime + (head.t8 ? 8'd15 : 8'd31)
                               : last_position_q[head.channel];
  assign next_position = position + 8'd1;
  assign codeword_wrap = (codeword == depth_m1);
  assign burst_end = is_byte && head.last;
  assign is_data = (position < kprime);
  assign word_end = is_byte && is_data && (position[2:0] == 3'd7 || next_position == kprime);
  assign pushes_order = head.marker || burst_end;
  assign pushes_job = burst_end;

  // A correction issued now writes the slot in the same cycle as this byte would.
  assign stall = fetch_i || (word_end && correction_read_i) || (pushes_order && !order_room_i) ||
      (pushes_job && !job_room_i);
  assign issue = head_valid && !stall;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      receiving_q <= '0;
      position_q <= '0;
      codeword_q <= '0;
      depth_m1_q <= '0;
      kprime_q <= '0;
      last_position_q <= '0;
      t8_q <= '0;
      slot_q <= '0;
      slot_free_q <= '1;
    end else begin
      if (issue && is_byte) begin
        position_q[head.channel]  <= codeword_wrap ? next_position : position;
        codeword_q[head.channel]  <= codeword_wrap ? '0 : codeword + 1'b1;
        receiving_q[head.channel] <= !burst_end;
        if (start) begin
          depth_m1_q[head.channel] <= depth_m1;
          kprime_q[head.channel] <= kprime;
          last_position_q[head.channel] <= last_position;
          t8_q[head.channel] <= t8;
          slot_q[head.channel] <= slot;
        end
      end
      if (issue && abort) begin
        receiving_q[head.channel] <= 1'b0;
      end

      // Slot ownership
      if (in_valid_i && in_ready_o && in_first_i && !in_marker_i) begin
        slot_free_q[in_channel_i] <= 1'b0;
      end
      if (issue && abort) begin
        slot_free_q[head.channel] <= 1'b1;
      end
      if (release_valid_i) begin
        slot_free_q[release_channel_i] <= 1'b1;
      end
    end
  end

  assign slot_free_o = slot_free_q;

  // Syndrome RAM
  logic ram_read;
  logic [RowBits-1:0] ram_read_row;
  row_t ram_rdata;
  logic s3_valid;
  logic [RowBits-1:0] s3_row;
  row_t s3_word;

  assign ram_read = fetch_i || (issue && is_byte);
  assign ram_read_row = fetch_i ? fetch_row_i : {head.channel, codeword};

  sw_ram_1r1w #(
      .Depth(NumRows),
      .Width(RowWidth)
  ) u_syndrome_ram (
      .clk_i          (clk_i),
      .read_i         (ram_read),
      .read_address_i (ram_read_row),
      .rdata_o        (ram_rdata),
      .write_i        (s3_valid),
      .write_address_i(s3_row),
      .wdata_i        (s3_word)
  );

  assign fetch_syndromes_o = ram_rdata.syndromes;

  // Horner stage
  logic s2_valid;
  logic s2_init;
  logic [RowBits-1:0] s2_row;
  logic [2:0] s2_byte;
  logic s2_word_end;
  logic [SlotAddrBits-1:0] s2_slot_address;
  logic [7:0] s2_data;
  logic s2_job_push;
  decode_job_t s2_job;
  logic s2_order_push;
  order_entry_t s2_order;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
      s2_job_push <= 1'b0;
      s2_order_push <= 1'b0;
    end else begin
      s2_valid <= issue && is_byte;
      s2_job_push <= issue && pushes_job;
      s2_order_push <= issue && pushes_order;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s2_init <= (position == 8'd0);
      s2_row <= {head.channel, codeword};
      s2_byte <= position[2:0];
      s2_word_end <= word_end;
      s2_slot_address <= {head.channel, codeword, position[7:3]};
      s2_data <= head.data;
      s2_job <= '{
          channel: ChannelWidth'(head.channel),
          depth_m1: DepthWidth'(depth_m1),
          t8: t8,
          kprime: kprime,
          slot: slot
      };
      s2_order <= '{
          channel: ChannelWidth'(head.channel),
          marker: head.marker,
          status: head.status,
          slot: head.marker ? head.slot : slot
      };
    end
  end

  // Rows in the two write stages are newer than the RAM output, so they are forwarded
  logic s4_valid;
  logic [RowBits-1:0] s4_row;
  row_t s4_word;
  row_t old_row;
  row_t new_row;

  always_comb begin
    if (s3_valid && s3_row == s2_row) begin
      old_row = s3_word;
    end else if (s4_valid && s4_row == s2_row) begin
      old_row = s4_word;
    end else begin
      old_row = ram_rdata;
    end
    if (s2_init) begin
      old_row.syndromes = '0;
    end

    new_row = old_row;
    for (int i = 0; i < NumSyndromes; i++) begin
      new_row.syndromes[i] = gf_apply(old_row.syndromes[i], horner_matrix[i]) ^ s2_data;
    end
    new_row.staging[8*s2_byte+:8] = s2_data;
  end

  // Write stage
  logic s3_slot_write;
  logic [SlotAddrBits-1:0] s3_slot_address;
  logic s3_job_push;
  decode_job_t s3_job;
  logic s3_order_push;
  order_entry_t s3_order;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_valid <= 1'b0;
      s3_slot_write <= 1'b0;
      s3_job_push <= 1'b0;
      s3_order_push <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_slot_write <= s2_valid && s2_word_end;
      s3_job_push <= s2_job_push;
      s3_order_push <= s2_order_push;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_row <= s2_row;
    s3_word <= new_row;
    s3_slot_address <= s2_slot_address;
    s3_job <= s2_job;
    s3_order <= s2_order;
    s4_row <= s3_row;
    s4_word <= s3_word;
  end

  assign slot_write_o = s3_slot_write;
  assign slot_write_address_o = s3_slot_address;
  assign slot_write_data_o = s3_word.staging;
  assign job_push_o = s3_job_push;
  assign job_o = s3_job;
  assign order_push_o = s3_order_push;
  assign order_o = s3_order;

endmodule
