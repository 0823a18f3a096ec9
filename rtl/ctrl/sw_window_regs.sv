// Window staging registers and the active and next window sets of every channel. A write to
// CH_WIN_CMD runs through a short pipeline that forms close_at = open_at + 4 len_sym in two
// halves and then updates the sets in one step, taking a window retirement of the same cycle
// into account. The command is answered only after that step, so no other write overlaps it.
// The counts of both sets live in a RAM that acquisition reads for one channel per cycle, and a
// small tag per channel lets a retirement that was decided on a replaced window be dropped.

module sw_window_regs #(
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
    output logic                                  command_done_o,
    output logic                                  command_error_o,
    input  logic                                  read_i,
    input  logic                                  read_global_i,
    input  logic [         ChannelIndexWidth-1:0] read_channel_i,
    input  logic [sw_ctrl_pkg::RegIndexWidth-1:0] read_index_i,
    output logic [    sw_ctrl_pkg::DataWidth-1:0] read_data_o,

    // Active window to the datapath, its view for one channel, and its retirement
    output logic [           NumChannels-1:0] window_valid_o,
    output logic [           NumChannels-1:0] window_new_o,
    output logic [           NumChannels-1:0] window_cancel_o,
    input  logic [     ChannelIndexWidth-1:0] window_read_channel_i,
    output logic                              window_view_valid_o,
    output logic                              window_view_free_run_o,
    output logic [    sw_pkg::CountWidth-1:0] window_view_open_at_o,
    output logic [    sw_pkg::CountWidth-1:0] window_view_close_at_o,
    output logic [sw_pkg::WindowTagWidth-1:0] window_view_tag_o,
    input  logic                              window_pop_i,
    input  logic [     ChannelIndexWidth-1:0] window_pop_channel_i,
    input  logic [sw_pkg::WindowTagWidth-1:0] window_pop_tag_i,
    output logic                              window_pop_accepted_o,

    // Set occupancy for CH_STATUS
    output logic [NumChannels-1:0] active_window_o,
    output logic [NumChannels-1:0] next_window_o
);

  import sw_pkg::*;
  import sw_ctrl_pkg::*;

  localparam int unsigned HighWidth = CountWidth - DataWidth;

  typedef struct packed {
    logic free_run;
    logic [CountWidth-1:0] open_at;
    logic [CountWidth-1:0] close_at;
  } window_t;

  // Staging registers
  logic [DataWidth-1:0] stage_open_low[NumChannels];
  logic [HighWidth-1:0] stage_open_high[NumChannels];
  logic stage_free_run[NumChannels];
  logic [DataWidth-1:0] stage_length[NumChannels];

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_stage
    logic selected;

    assign selected = write_i && !write_global_i && (write_channel_i == ChannelIndexWidth'(ch));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        stage_open_low[ch]  <= '0;
        stage_open_high[ch] <= '0;
        stage_free_run[ch]  <= 1'b0;
        stage_length[ch]    <= '0;
      end else if (selected) begin
        case (write_index_i)
          ChWinOpenLo: stage_open_low[ch] <= write_data_i;
          ChWinOpenHi: begin
            stage_open_high[ch] <= write_data_i[HighWidth-1:0];
            stage_free_run[ch]  <= write_data_i[WinFreeRunBit];
          end
          ChWinLen:    stage_length[ch] <= write_data_i;
          default:     ;
        endcase
      end
    end
  end

  // Command pipeline: capture, low half of close_at, high half
  logic capture_valid;
  logic [ChannelIndexWidth-1:0] capture_channel;
  logic capture_arm;
  logic capture_cancel;
  logic capture_free_run;
  logic [CountWidth-1:0] capture_open_at;
  logic [DataWidth-1:0] capture_length;

  logic low_valid;
  logic [ChannelIndexWidth-1:0] low_channel;
  logic low_arm;
  logic low_cancel;
  logic low_free_run;
  logic [CountWidth-1:0] low_open_at;
  logic [1:0] low_length_high;
  logic [DataWidth:0] low_sum;

  logic apply_valid;
  logic [ChannelIndexWidth-1:0] apply_channel;
  logic apply_arm;
  logic apply_cancel;
  window_t apply_window;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_valid <= 1'b0;
      low_valid     <= 1'b0;
      apply_valid   <= 1'b0;
    end else begin
      capture_valid <= write_i && !write_global_i && (write_index_i == ChWinCmd);
      low_valid     <= capture_valid;
      apply_valid   <= low_valid;
    end
  end

  // The apply stage holds its command until the next one, so the view can bypass the RAM in the
  // cycle after a write
  always_ff @(posedge clk_i) begin
    capture_channel <= write_channel_i;
    capture_arm <= write_data_i[WinCmdArmBit];
    capture_cancel <= write_data_i[WinCmdCancelBit];
    capture_free_run <= stage_free_run[write_channel_i];
    capture_open_at <= {stage_open_high[write_channel_i], stage_open_low[write_channel_i]};
    capture_length <= stage_length[write_channel_i];

    low_channel <= capture_channel;
    low_arm <= capture_arm;
    low_cancel <= capture_cancel;
    low_free_run <= capture_free_run;
    low_open_at <= capture_open_at;
    low_length_high <= capture_length[DataWidth-1-:2];
    low_sum          <= {1'b0, capture_open_at[DataWidth-1:0]} +
                        {1'b0, capture_length[DataWidth-3:0], 2'b00};

    if (low_valid) begin
      apply_channel <= low_channel;
      apply_arm <= low_arm;
      apply_cancel <= low_cancel;
      apply_window.free_run <= low_free_run;
      apply_window.open_at <= low_open_at;
      apply_window.close_at <= {
        low_open_at[CountWidth-1:DataWidth] + HighWidth'(low_length_high) + HighWidth'(low_sum[DataWidth]),
        low_sum[DataWidth-1:0]
      };
    end
  end

  // Window sets. Each channel owns two words of the window RAM and a flop that says which word is
  // active, so retiring a window flips the flop and the counts never move. Valid bits stay in
  // flops because acquisition looks at every channel's active flag in every cycle.
  //
  // The tag counts the commands that change a live active set or write the active word. A step
  // whose view was replaced or cancelled while it was in flight returns a stale tag with its
  // retirement, which is dropped here. Commands apply at least four cycles apart, so at most two
  // changes fall inside one step and two bits never wrap.
  localparam int unsigned SetAddrWidth = ChannelIndexWidth + 1;
  localparam int unsigned SetWidth = 1 + 2 * CountWidth;

  logic [NumChannels-1:0] active_slot;
  logic [1:0] slot_valid[NumChannels];
  logic [NumChannels-1:0] fill;
  logic [NumChannels-1:0] fill_slot;
  logic [NumChannels-1:0] reject;
  logic [WindowTagWidth-1:0] tag[NumChannels];
  logic [NumChannels-1:0] slot_next;
  logic [NumChannels-1:0] active_next;
  logic [WindowTagWidth-1:0] tag_next[NumChannels];

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_sets
    logic pop;
    logic command;
    logic slot_new;
    logic active_new;
    logic next_new;

    assign pop = window_pop_i && (window_pop_channel_i == ChannelIndexWidth'(ch))
        && (window_pop_tag_i == tag[ch]);
    assign command = apply_valid && (apply_channel == ChannelIndexWidth'(ch));

    // Retire first, then cancel, then arm, all in one step. CANCEL and ARM written together
    // replace whatever was queued by the staged window.
    always_comb begin
      slot_new   = active_slot[ch];
      active_new = slot_valid[ch][active_slot[ch]];
      next_new   = slot_valid[ch][!active_slot[ch]];
      if (pop) begin
        slot_new   = !active_slot[ch];
        active_new = next_new;
        next_new   = 1'b0;
      end

      if (command && apply_cancel) begin
        active_new = 1'b0;
        next_new   = 1'b0;
      end

      fill[ch] = 1'b0;
      fill_slot[ch] = slot_new;
      reject[ch] = 1'b0;
      if (command && apply_arm) begin
        if (!active_new) begin
          active_new = 1'b1;
          fill[ch]   = 1'b1;
        end else if (!next_new) begin
          next_new = 1'b1;
          fill[ch] = 1'b1;
          fill_slot[ch] = !slot_new;
        end else begin
          reject[ch] = 1'b1;
        end
      end
    end

    assign slot_next[ch] = slot_new;
    assign active_next[ch] = active_new;
    assign tag_next[ch] = tag[ch] + WindowTagWidth'((fill[ch] && (fill_slot[ch] == slot_new))
        || (command && apply_cancel && !fill[ch] && slot_valid[ch][slot_new]));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        active_slot[ch] <= 1'b0;
        slot_valid[ch]  <= '0;
        tag[ch]         <= '0;
      end else begin
        active_slot[ch] <= slot_new;
        slot_valid[ch][slot_new] <= active_new;
        slot_valid[ch][!slot_new] <= next_new;
        tag[ch] <= tag_next[ch];
      end
    end

    assign window_valid_o[ch]  = slot_valid[ch][active_slot[ch]];
    assign window_new_o[ch]    = fill[ch] && (fill_slot[ch] == slot_new);
    assign window_cancel_o[ch] = command && apply_cancel;
    assign active_window_o[ch] = slot_valid[ch][active_slot[ch]];
    assign next_window_o[ch]   = slot_valid[ch][!active_slot[ch]];
  end

  // Window RAM, written by ARM and read for one channel per cycle by acquisition. The view shows
  // the sets as they stand after this cycle's update. A write to the word being read bypasses
  // the RAM, whose result for a read and write of one word is not defined for the macros.
  logic view_read;
  logic view_hit;
  logic [SetAddrWidth-1:0] view_address;
  logic [SetAddrWidth-1:0] fill_address;
  logic view_valid;
  logic view_bypass;
  logic [WindowTagWidth-1:0] view_tag;
  logic [SetWidth-1:0] view_word;
  logic [SetWidth-1:0] ram_word;

  assign view_address = {window_read_channel_i, slot_next[window_read_channel_i]};
  assign fill_address = {apply_channel, fill_slot[apply_channel]};
  assign view_hit = |fill && (fill_address == view_address);
  assign view_read = slot_valid[window_read_channel_i][slot_next[window_read_channel_i]] && !view_hit;

  sw_ram_1r1w #(
      .Depth(2 * NumChannels),
      .Width(SetWidth)
  ) u_sets (
      .clk_i          (clk_i),
      .read_i         (view_read),
      .read_address_i (view_address),
      .rdata_o        (ram_word),
      .write_i        (|fill),
      .write_address_i(fill_address),
      .wdata_i        ({apply_window.free_run, apply_window.open_at, apply_window.close_at})
  );

  // Only words of a live window are read, so the view is masked until the read has been made
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      view_valid  <= 1'b0;
      view_bypass <= 1'b0;
      view_tag    <= '0;
    end else begin
      view_valid  <= active_next[window_read_channel_i];
      view_bypass <= view_hit;
      view_tag    <= tag_next[window_read_channel_i];
    end
  end

  assign view_word = view_bypass
      ? {apply_window.free_run, apply_window.open_at, apply_window.close_at} : ram_word;
  assign window_view_valid_o = view_valid;
  assign window_view_tag_o = view_tag;
  assign {window_view_free_run_o, window_view_open_at_o, window_view_close_at_o} =
      view_valid ? view_word : '0;

  assign window_pop_accepted_o = window_pop_i && (window_pop_tag_i == tag[window_pop_channel_i]);

  assign command_done_o = apply_valid;
  assign command_error_o = |reject;

  // Register reads
  always_ff @(posedge clk_i) begin
    read_data_o <= '0;
    if (read_i && !read_global_i) begin
      case (read_index_i)
        ChWinOpenLo: read_data_o <= stage_open_low[read_channel_i];
        ChWinOpenHi: begin
          read_data_o <= DataWidth'(stage_open_high[read_channel_i]);
          read_data_o[WinFreeRunBit] <= stage_free_run[read_channel_i];
        end
        ChWinLen:    read_data_o <= stage_length[read_channel_i];
        default:     read_data_o <= '0;
      endcase
    end
  end

endmodule
