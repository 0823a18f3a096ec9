// Demodulator invariants: issue spacing, one symbol per channel, fixed latency, pass-through and the late hold

module sw_demod_chk
  import sw_pkg::*;
  import sw_demod_pkg::SymbolCountWidth, sw_demod_pkg::LoadSymbol, sw_demod_pkg::InterpWidth;
  import sw_demod_pkg::EarlyLoadSymbol;
  import sw_demod_pkg::estimate_block_end, sw_demod_pkg::follow_block_end;
  import sw_demod_pkg::follow_flag, sw_demod_pkg::follow_start;
  import sw_demod_pkg::FollowStartSymbol, sw_demod_pkg::FollowEarlySymbol;
  import sw_demod_pkg::follow_block_t, sw_demod_pkg::FollowBlockStateWidth, sw_demod_pkg::EarlyWidth;
  import sw_demod_pkg::FollowFlag;
  import sw_demod_pkg::LockActivityWidth, sw_demod_pkg::LockActivityGate, sw_demod_pkg::LockActivityRise;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         issue_valid_i,
    input logic [ChannelIndexWidth-1:0] issue_channel_i,
    input logic                         issue_flush_i,
    input ctx_t                         issue_ctx_i,

    input logic                            symbol_valid_i,
    input logic    [ChannelIndexWidth-1:0] symbol_channel_i,
    input symbol_t                         symbol_i,

    input logic entry_push_i,
    input logic entry_ready_i,
    input logic entry_pop_i,
    input logic esn0_push_i,
    input logic esn0_ready_i,
    input logic esn0_valid_i,
    input logic entry_valid_i,
    input logic measure_valid_i,
    input logic rotated_valid_i,
    input logic [2:0] rotated_index_i,
    input logic vector_push_i,
    input logic vector_ready_i,
    input logic vector_pop_i,
    input logic vector_valid_i,
    input logic filtered_valid_i,
    input logic inject_i,
    input logic rotate_i
);

  localparam int unsigned Latency = 38;
  localparam int unsigned Spacing = 8;
  localparam int unsigned GapWidth = 4;

  logic [GapWidth-1:0] gap;
  logic [NumChannels-1:0] in_flight;
  logic issue_block_end;
  logic issue_follow_end;
  logic issue_follow_step;
  logic issue_in_follow;
  logic issue_following;
  logic issue_starting;
  follow_block_t issue_follow_block;

  assign issue_block_end = estimate_block_end(issue_ctx_i.carrier.symbol_count);
  assign issue_follow_end = follow_block_end(
      issue_ctx_i.carrier.symbol_count, issue_ctx_i.carrier.early
  );

  assign issue_following = follow_flag(issue_ctx_i.carrier.symbol_count, issue_ctx_i.carrier.early);
  assign issue_starting = !issue_ctx_i.fsync.uw_found && follow_start(
      issue_ctx_i.carrier.symbol_count,
      issue_ctx_i.carrier.early,
      issue_ctx_i.carrier.loaded,
      issue_ctx_i.fsync.blocks.data_seen != '0
  );
  assign issue_in_follow = issue_following || issue_starting;
  assign issue_follow_block = follow_block_t'(issue_ctx_i.carrier.early[FollowBlockStateWidth-1:0]);

  // A follow block end that may step the frequency, with the block before it clean
  assign issue_follow_step = issue_follow_end && issue_follow_block.reference_valid;

  // Cycles since the last issue, saturating
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gap <= GapWidth'(Spacing);
    end else if (issue_valid_i) begin
      gap <= '0;
    end else if (gap != '1) begin
      gap <= gap + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight <= '0;
    end else begin
      if (symbol_valid_i) begin
        in_flight[symbol_channel_i] <= 1'b0;
      end
      if (issue_valid_i) begin
        in_flight[issue_channel_i] <= 1'b1;
      end
    end
  end

  // Issue rules the pipeline relies on
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> gap >= GapWidth'(Spacing - 1))
  else $error("issues closer than %0d cycles", Spacing);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> !in_flight[issue_channel_i] ||
      (symbol_valid_i && symbol_channel_i == issue_channel_i))
  else $error("second symbol of channel %0d in flight", issue_channel_i);

  // One record per issue after the fixed latency, same channel
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> ##Latency symbol_valid_i && symbol_channel_i == $past(
      issue_channel_i, Latency
  ))
  else $error("record missing or late");

  assert property (@(posedge clk_i) disable iff (!rst_ni) symbol_valid_i |-> $past(
      issue_valid_i, Latency
  ))
  else $error("record without issue");

  // Frame sync section untouched, the whole context on a flush visit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i |-> symbol_i.ctx.fsync == $past(
      issue_ctx_i.fsync, Latency
  ))
  else $error("frame sync context changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && symbol_i.flush |->
      $past(
      issue_flush_i, Latency
  ) && symbol_i.ctx == $past(
      issue_ctx_i, Latency
  ))
  else $error("flush record changed");

  // Once data_seen is set the loop frequency holds until the UW, unless the early or the
  // preamble load lands or a follow block steps it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && $past(
      issue_ctx_i.carrier.score.preamble.data_seen && !issue_ctx_i.fsync.uw_found &&
          issue_ctx_i.carrier.symbol_count != SymbolCountWidth'(LoadSymbol) &&
          issue_ctx_i.carrier.symbol_count != SymbolCountWidth'(EarlyLoadSymbol) &&
          !issue_follow_step,
      Latency
  ) |-> symbol_i.ctx.carrier.freq == $past(
      issue_ctx_i.carrier.freq, Latency
  ))
  else $error("loop frequency moved after data_seen");

  // From the hold on symbol 96 to the UW the loop frequency moves only on the load and on the
  // symbol after a follow block whose block before was clean
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      !issue_ctx_i.fsync.uw_found &&
          issue_ctx_i.carrier.symbol_count >= SymbolCountWidth'(LoadSymbol - 1) &&
          issue_ctx_i.carrier.symbol_count != SymbolCountWidth'(LoadSymbol) && !issue_follow_step,
      Latency
  ) |-> symbol_i.ctx.carrier.freq == $past(
      issue_ctx_i.carrier.freq, Latency
  ))
  else $error("loop frequency moved in the hold off the load and the follow steps");

  // The block angle moves only on the symbol after a preamble or follow block, and the lag sum
  // only after a preamble block or in the follow, which sums its halves there
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      issue_ctx_i.fsync.uw_found || !(issue_block_end || issue_follow_end), Latency
  ) |-> symbol_i.ctx.carrier.last_angle == $past(
      issue_ctx_i.carrier.last_angle, Latency
  ))
  else $error("estimate block angle moved between blocks");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      issue_ctx_i.fsync.uw_found || !(issue_block_end || issue_in_follow), Latency
  ) |-> symbol_i.ctx.carrier.lag_sum == $past(
      issue_ctx_i.carrier.lag_sum, Latency
  ))
  else $error("lag sum moved between blocks");

  // In the follow the kept levels and the reference flag move only after a block, and the first
  // symbol clears them and sets the follow flag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      !issue_ctx_i.fsync.uw_found && issue_in_follow && !issue_follow_end, Latency
  ) |-> symbol_i.ctx.carrier.early == ($past(
      issue_starting, Latency
  ) ? FollowFlag : $past(
      issue_ctx_i.carrier.early, Latency
  )))
  else $error("follow block state moved inside a block");

  // The follow flag is clear from the load to the start, holds from there to the UW, and is
  // set on every search symbol from 305 on
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      !issue_ctx_i.fsync.uw_found &&
          issue_ctx_i.carrier.symbol_count >= SymbolCountWidth'(LoadSymbol),
      Latency
  ) |-> follow_flag(
      symbol_i.ctx.carrier.symbol_count, symbol_i.ctx.carrier.early
  ) == $past(
      issue_in_follow, Latency
  ))
  else $error("follow flag off its start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      !issue_ctx_i.fsync.uw_found &&
          issue_ctx_i.carrier.symbol_count >= SymbolCountWidth'(FollowStartSymbol),
      Latency
  ) |-> $past(
      issue_in_follow, Latency
  ))
  else $error("search past symbol 305 not following");

  // Only a search that missed the load after a data block follows before symbol 305
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && $past(
      !issue_ctx_i.fsync.uw_found && issue_in_follow &&
          issue_ctx_i.carrier.symbol_count < SymbolCountWidth'(FollowStartSymbol),
      Latency
  ) |-> $past(
      issue_ctx_i.carrier.symbol_count >= SymbolCountWidth'(FollowEarlySymbol) &&
          !issue_ctx_i.carrier.loaded && issue_ctx_i.fsync.blocks.data_seen != '0,
      Latency
  ))
  else $error("early follow without a data block or after the load");

  // After the UW the lock surplus holds while the decision activity is low, and the activity
  // follows its own rule
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && symbol_i.ctx.fsync.uw_found &&
      $past(
      issue_ctx_i.carrier.uw_seen &&
          issue_ctx_i.carrier.score.lock_activity < LockActivityWidth'(LockActivityGate),
      Latency
  ) |-> symbol_i.ctx.carrier.lock_metric == $past(
      issue_ctx_i.carrier.lock_metric, Latency
  ))
  else $error("lock surplus moved on a quiet stretch");

  // The timing integrator holds under the same gate
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && symbol_i.ctx.fsync.uw_found &&
      $past(
      issue_ctx_i.carrier.uw_seen &&
          issue_ctx_i.carrier.score.lock_activity < LockActivityWidth'(LockActivityGate),
      Latency
  ) |-> symbol_i.ctx.timing.integrator == $past(
      issue_ctx_i.timing.integrator, Latency
  ))
  else $error("timing integrator moved on a quiet stretch");

  function automatic logic [LockActivityWidth-1:0] next_activity(
      input logic [LockActivityWidth-1:0] activity, input logic [1:0] changes);
    int raised;
    raised = int'(activity) + int'(LockActivityRise) * int'(changes) - 1;
    if (raised < 0) begin
      return '0;
    end
    return (raised >= 2 ** LockActivityWidth) ? '1 : LockActivityWidth'(raised);
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i && !symbol_i.first && !symbol_i.flush && symbol_i.ctx.fsync.uw_found &&
      $past(
      issue_ctx_i.carrier.uw_seen, Latency
  ) |-> symbol_i.ctx.carrier.score.lock_activity == next_activity(
      $past(
          issue_ctx_i.carrier.score.lock_activity, Latency
      ),
      2'(symbol_i.interp[1].i[InterpWidth-1] != $past(
          issue_ctx_i.carrier.previous_sign_i, Latency
      )) + 2'(symbol_i.interp[3].q[InterpWidth-1] != $past(
          issue_ctx_i.carrier.previous_sign_q, Latency))
  ))
  else $error("lock activity off its rule");

  // Record FIFO and interpolant sequence
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_push_i |-> entry_ready_i)
  else $error("record FIFO overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_pop_i |-> entry_valid_i)
  else $error("record FIFO underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) esn0_push_i |-> esn0_ready_i)
  else $error("Es/N0 FIFO overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_pop_i |-> esn0_valid_i)
  else $error("Es/N0 FIFO underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotated_valid_i && rotated_index_i < 3'd4 |=> rotated_valid_i &&
      rotated_index_i == $past(
      rotated_index_i
  ) + 1'b1)
  else $error("interpolants out of sequence");

  assert property (@(posedge clk_i) disable iff (!rst_ni) measure_valid_i |=> !measure_valid_i)
  else $error("measure longer than a cycle");

  // Block sum requests and their slot after the fifth interpolant
  assert property (@(posedge clk_i) disable iff (!rst_ni) vector_push_i |-> vector_ready_i)
  else $error("block sum request FIFO overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vector_pop_i |-> vector_valid_i)
  else $error("block sum request FIFO underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_i |-> !filtered_valid_i)
  else $error("block sum meets an interpolant at the CORDIC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rotate_i |-> !filtered_valid_i && !inject_i)
  else $error("estimate point meets another item at the CORDIC");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotated_valid_i && rotated_index_i == 3'd6 |-> $past(
      rotated_valid_i && rotated_index_i == 3'd4, 2
  ))
  else $error("estimate point not two cycles after the fifth interpolant");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rotated_valid_i && rotated_index_i == 3'd5 |-> $past(
      rotated_valid_i && rotated_index_i == 3'd4
  ))
  else $error("block angle not right after the fifth interpolant");

endmodule

bind sw_demod sw_demod_chk #(
    .NumChannels(NumChannels)
) u_demod_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .issue_valid_i   (issue.valid),
    .issue_channel_i (issue.channel),
    .issue_flush_i   (issue.flush),
    .issue_ctx_i     (issue.ctx),
    .symbol_valid_i  (symbol.valid),
    .symbol_channel_i(symbol.channel),
    .symbol_i        (symbol.symbol),
    .entry_push_i    (entry_push),
    .entry_ready_i   (entry_ready),
    .entry_pop_i     (entry_pop),
    .esn0_push_i     (esn0_delay[EsN0Delay-1]),
    .esn0_ready_i    (esn0_ready),
    .esn0_valid_i    (esn0_valid),
    .entry_valid_i   (entry_valid),
    .measure_valid_i (measure.valid),
    .rotated_valid_i (rotated.valid),
    .rotated_index_i (rotated.index),
    .vector_push_i   (captured),
    .vector_ready_i  (vector_ready),
    .vector_pop_i    (vector_pop),
    .vector_valid_i  (vector_valid),
    .filtered_valid_i(filtered.valid),
    .inject_i        (inject),
    .rotate_i        (rotate)
);
