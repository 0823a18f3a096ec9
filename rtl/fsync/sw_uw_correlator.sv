// Soft unique-word correlator. Each searching visit quantizes the symbol's eight
// interpolant rails to 6 bits against the channel's preamble level, reads the channel's
// 64-symbol window at four timing phases (16 positions per cycle), and correlates it with
// the UW under both the symbol and the half-symbol alignment. Each word's terms are summed
// over two cycles, in groups of eight and then into the running sums. The new symbol then
// replaces the oldest one in the window. Metrics appear eight cycles after the visit.

module sw_uw_correlator
  import sw_pkg::*;
  import sw_demod_pkg::InterpWidth, sw_demod_pkg::NumInterp, sw_demod_pkg::cplx_t;
  import sw_fsync_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                start_i,
    input logic        [ChannelIndexWidth-1:0] channel_i,
    input logic                                search_i,
    input logic                                first_i,
    input logic        [                 15:0] symbol_count_i,
    input logic        [                  1:0] uw_select_i,
    input logic        [ SignalLevelWidth-1:0] level_i,
    input logic                                restart_i,
    input logic        [ SignalLevelWidth-1:0] restart_level_i,
    input logic signed [  WindowSoftWidth-1:0] carry_soft_i,
    input cplx_t       [        NumInterp-1:0] interp_i,

    output logic        [SignalLevelWidth-1:0] level_o,
    output logic        [  MagnitudeWidth-1:0] threshold_o,
    output logic signed [ WindowSoftWidth-1:0] carry_soft_o,
    output logic signed [     MetricWidth-1:0] metric_symbol_o[NumPhases],
    output logic signed [     MetricWidth-1:0] metric_half_o  [NumPhases],
    output logic signed [     MetricWidth-1:0] first_symbol_o [NumPhases],
    output logic signed [     MetricWidth-1:0] first_half_o   [NumPhases]
);

  localparam int unsigned WordIndexWidth = $clog2(WindowWords);
  localparam int unsigned AddressWidth = ChannelIndexWidth + WordIndexWidth;
  localparam int unsigned ShiftWidth = $clog2(SignalLevelWidth);
  localparam int unsigned TermWidth = WindowSoftWidth + 1;
  localparam int unsigned TreeTerms = 2 * WordSlots;
  localparam int unsigned GroupTerms = 8;
  localparam int unsigned Groups = TreeTerms / GroupTerms;
  localparam int unsigned PartialWidth = TermWidth + $clog2(GroupTerms);
  localparam int SoftLimit = 2 ** (WindowSoftWidth - 1) - 1;
  localparam int unsigned Steps = 7;

  typedef logic signed [WindowSoftWidth-1:0] soft_value_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [InterpWidth+2:0] scaled_t;

  logic [Steps-1:0] step;

  // Visit registers
  logic [ChannelIndexWidth-1:0] channel;
  logic search;
  logic first;
  logic [15:0] symbol_count;
  logic [1:0] uw_select;
  logic [SignalLevelWidth-1:0] level;
  logic restart;
  logic [SignalLevelWidth-1:0] restart_level;
  soft_value_t carry_soft;
  cplx_t [NumInterp-1:0] interp;
  logic [PositionWidth-1:0] write_position;

  // Quantizer setup
  logic [ShiftWidth-1:0] level_msb;
  logic [ShiftWidth-1:0] msb;
  logic [ShiftWidth-1:0] shift;
  logic factor_three;
  logic [SignalLevelWidth:0] sample_level;
  logic [UwHalfSymbols-1:0] pattern;
  scaled_t scaled_i[NumPhases];
  scaled_t scaled_q[NumPhases];
  scaled_t scaled_carry;

  // Current symbol at each phase
  soft_value_t current_i[NumPhases];
  soft_value_t current_q[NumPhases];

  // Window read and accumulation
  logic [WordIndexWidth-1:0] read_word;
  logic [WordIndexWidth-1:0] tree_word;
  logic [WordIndexWidth-1:0] next_tree_word;
  logic [WordSlots-1:0] slot_keep;
  logic [WordSlots-1:0] slot_sign_i;
  logic [WordSlots-1:0] slot_sign_q;
  logic [WordSlots-1:0] slot_sign_half;
  logic [WordSlots-1:0] slot_early;
  logic [WordSlots-1:0] slot_early_half;
  logic [WordWidth-1:0] read_data[NumPhases];
  logic [WordWidth-1:0] window_word[NumPhases];

  function automatic logic signed [TermWidth-1:0] term(input soft_value_t value,
                                                       input logic negate);
    logic signed [TermWidth-1:0] wide;
    wide = TermWidth'(value);
    return negate ? -wide : wide;
  endfunction

  function automatic scaled_t scale(input logic signed [InterpWidth-1:0] value,
                                    input logic factor3);
    return (scaled_t'(value) <<< 1) + (factor3 ? scaled_t'(value) : '0);
  endfunction

  function automatic soft_value_t saturate(input scaled_t value,
                                           input logic [ShiftWidth-1:0] amount);
    scaled_t rounded;
    rounded = value;
    if (amount != '0) begin
      rounded = (value + (scaled_t'(1) <<< (amount - 1'b1))) >>> amount;
    end
    if (rounded > scaled_t'(SoftLimit)) begin
      return soft_value_t'(SoftLimit);
    end else if (rounded < -scaled_t'(SoftLimit)) begin
      return -soft_value_t'(SoftLimit);
    end
    return soft_value_t'(rounded);
  endfunction

  function automatic partial_t group_sum(input term_t terms[TreeTerms], input int unsigned group);
    partial_t partial[GroupTerms];
    for (int index = 0; index < GroupTerms; index++) begin
      partial[index] = PartialWidth'(terms[GroupTerms*group+index]);
    end
    for (int width = GroupTerms / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  function automatic metric_t word_sum(input partial_t partials[Groups]);
    metric_t partial[Groups];
    for (int index = 0; index < Groups; index++) begin
      partial[index] = MetricWidth'(partials[index]);
    end
    for (int width = Groups / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  function automatic logic [InterpWidth-1:0] magnitude(input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step <= '0;
    end else begin
      step <= {step[Steps-2:0], start_i};
    end
  end

  // Capture the visit
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      channel <= channel_i;
      search <= search_i;
      first <= first_i;
      symbol_count <= symbol_count_i;
      uw_select <= uw_select_i;
      level <= level_i;
      restart <= restart_i;
      restart_level <= restart_level_i;
      carry_soft <= carry_soft_i;
      interp <= interp_i;
      write_position <= symbol_count_i[PositionWidth-1:0];
    end
  end

  // Quantizer step from the level, and the pattern rotated to the window
  always_comb begin
    level_msb = '0;
    for (int bit_index = 0; bit_index < SignalLevelWidth; bit_index++) begin
      if (level[bit_index]) begin
        level_msb = ShiftWidth'(bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step[0]) begin
      logic [UwHalfSymbols-1:0] pairs;
      // Both rails at tau, so that data reads one rail on its chip and the other between chips at
      // every rotation. At their own instants both rails would fall between chips at 90 and 270
      // degrees, and the low level would put the threshold near a third of the UW peak.
      sample_level <= (SignalLevelWidth + 1)'(magnitude(
          interp[1].i
      )) + (SignalLevelWidth + 1)'(magnitude(
          interp[1].q
      ));

      // A lands between 12 and 18 steps after scaling by 2 or 3 and shifting by msb - 3
      factor_three <= (level_msb == '0) || !level[level_msb-1'b1];
      shift <= (level_msb < ShiftWidth'(3)) ? '0 : level_msb - ShiftWidth'(3);
      msb <= level_msb;

      // Position p of the window holds UW symbol (p - write_position - 1) mod 64
      for (int pair = 0; pair < UwSymbols; pair++) begin
        pairs[2*pair+1] = UwPattern[uw_select][UwHalfSymbols-1-2*pair];
        pairs[2*pair]   = UwPattern[uw_select][UwHalfSymbols-2-2*pair];
      end
      pattern <= UwHalfSymbols'(({pairs, pairs} << (2 * (write_position + 1'b1))) >> UwHalfSymbols);
    end
  end

  // Level average and threshold, half the noise-free peak. A step of the carrier follow sets the
  // level from the restarted amplitude, which applies from the next visit.
  always_ff @(posedge clk_i) begin
    if (step[1]) begin
      logic signed [SignalLevelWidth+1:0] difference;
      logic [SignalLevelWidth+1:0] scaled_level;
      logic [SignalLevelWidth+9:0] threshold;
      difference = $signed({1'b0, sample_level}) - $signed({2'b0, level});
      if (first) begin
        level_o <= sample_level[SignalLevelWidth-1:0];
      end else if (restart) begin
        level_o <= restart_level;
      end else if (symbol_count < 16'(LevelSymbols)) begin
        level_o <= SignalLevelWidth'($signed({2'b0, level}) + (difference >>> 4));
      end else begin
        level_o <= level;
      end
      scaled_level = ((SignalLevelWidth + 2)'(level) << 1) +
          (factor_three ? (SignalLevelWidth + 2)'(level) : '0);
      threshold = ((SignalLevelWidth + 10)'(scaled_level) << 8) >> msb;
      if (level == '0 || threshold >= (SignalLevelWidth + 10)'(2 ** MagnitudeWidth)) begin
        threshold_o <= '1;
      end else begin
        threshold_o <= MagnitudeWidth'(threshold);
      end
    end
  end

  // Quantize the current symbol in two steps. Phase 0 takes its I rail from the previous visit.
  always_ff @(posedge clk_i) begin
    if (step[1]) begin
      for (int phase = 1; phase < NumPhases; phase++) begin
        scaled_i[phase] <= scale(interp[phase-1].i, factor_three);
      end
      for (int phase = 0; phase < NumPhases; phase++) begin
        scaled_q[phase] <= scale(interp[phase+1].q, factor_three);
      end
      scaled_carry <= scale(interp[3].i, factor_three);
    end
    if (step[2]) begin
      current_i[0] <= carry_soft;
      for (int phase = 1; phase < NumPhases; phase++) begin
        current_i[phase] <= saturate(scaled_i[phase], shift);
      end
      for (int phase = 0; phase < NumPhases; phase++) begin
        current_q[phase] <= saturate(scaled_q[phase], shift);
      end
      carry_soft_o <= saturate(scaled_carry, shift);
    end
  end

  // Window RAMs, read oldest word last so that it can be rewritten without a buffer. During the
  // first 64 symbols of a burst the reads return words this burst has not written yet. Those
  // sums are never used, because candidates start at symbol 64.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      read_word <= symbol_count_i[PositionWidth-1-:WordIndexWidth] + 1'b1;
    end else if (|step[2:0]) begin
      read_word <= read_word + 1'b1;
    end
  end

  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_window
    logic [WordWidth-1:0] merged;

    always_comb begin
      merged = window_word[phase];
      merged[SlotWidth*write_position[PositionWidth-WordIndexWidth-1:0]+:SlotWidth] = {
        current_i[phase], current_q[phase]
      };
    end

    sw_ram_sp #(
        .Depth(NumChannels * WindowWords),
        .Width(WordWidth)
    ) u_window (
        .clk_i    (clk_i),
        .enable_i (search && (|step[3:0] || step[5])),
        .write_i  (step[5]),
        .address_i(AddressWidth'({channel, read_word})),
        .wdata_i  (merged),
        .rdata_o  (read_data[phase])
    );
  end

  always_ff @(posedge clk_i) begin
    if (|step[4:1]) begin
      window_word <= read_data;
    end
  end

  // Pattern bits and the skipped slot of the next word are registered along with its index.
  // Selecting them from the 128-bit pattern in the sum cycle put that select in front of the
  // adder trees, which failed setup after placement.
  always_comb begin
    next_tree_word = tree_word;
    if (step[1]) begin
      next_tree_word = write_position[PositionWidth-1-:WordIndexWidth] + 1'b1;
    end else if (|step[5:2]) begin
      next_tree_word = tree_word + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|step[5:1]) begin
      tree_word <= next_tree_word;
      // UW symbol k sits at position write_position + 1 + k, and the half-symbol alignment's Q
      // rail pairs position write_position + k with it
      for (int slot = 0; slot < WordSlots; slot++) begin
        logic [PositionWidth-1:0] position;
        logic [PositionWidth-1:0] next_position;
        position = PositionWidth'(next_tree_word * WordSlots + slot);
        next_position = position + 1'b1;
        slot_keep[slot] <= position != write_position;
        slot_sign_i[slot] <= pattern[2*position+1];
        slot_sign_q[slot] <= pattern[2*position];
        slot_sign_half[slot] <= pattern[2*next_position+1];
        slot_early[slot] <= PositionWidth'(position - write_position - 1'b1) <
            PositionWidth'(FirstHalfSymbols);
        slot_early_half[slot] <= PositionWidth'(position - write_position) <
            PositionWidth'(FirstHalfSymbols);
      end
    end
  end

  // Correlation sums. A word's 32 terms per sum are added in groups of eight in one cycle and
  // into the running sum in the next, because the whole tree and the accumulator in one cycle
  // failed setup after global routing.
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_sum
    term_t symbol_terms[TreeTerms];
    term_t half_terms[TreeTerms];
    term_t first_symbol_terms[TreeTerms];
    term_t first_half_terms[TreeTerms];
    partial_t symbol_partial[Groups];
    partial_t half_partial[Groups];
    partial_t first_symbol_partial[Groups];
    partial_t first_half_partial[Groups];
    metric_t current_symbol;
    metric_t current_half;
    metric_t symbol_sum;
    metric_t half_sum;
    metric_t first_symbol_sum;
    metric_t first_half_sum;

    // Terms of one word, the half-symbol I rail negated
    always_comb begin
      for (int slot = 0; slot < WordSlots; slot++) begin
        soft_value_t value_i;
        soft_value_t value_q;
        term_t term_ii;
        term_t term_qq;
        term_t term_hi;
        term_t term_hq;
        value_i = window_word[phase][SlotWidth*slot+WindowSoftWidth+:WindowSoftWidth];
        value_q = window_word[phase][SlotWidth*slot+:WindowSoftWidth];
        term_ii = '0;
        term_qq = '0;
        term_hi = '0;
        if (slot_keep[slot]) begin
          term_ii = term(value_i, slot_sign_i[slot]);
          term_qq = term(value_q, slot_sign_q[slot]);
          term_hi = term(value_i, !slot_sign_q[slot]);
        end
        term_hq = term(value_q, slot_sign_half[slot]);
        symbol_terms[slot] = term_ii;
        symbol_terms[WordSlots+slot] = term_qq;
        half_terms[slot] = term_hq;
        half_terms[WordSlots+slot] = term_hi;
        first_symbol_terms[slot] = slot_early[slot] ? term_ii : '0;
        first_symbol_terms[WordSlots+slot] = slot_early[slot] ? term_qq : '0;
        first_half_terms[slot] = slot_early_half[slot] ? term_hq : '0;
        first_half_terms[WordSlots+slot] = slot_early[slot] ? term_hi : '0;
      end
    end

    // Group partials, one word per cycle
    always_ff @(posedge clk_i) begin
      if (|step[5:2]) begin
        for (int group = 0; group < Groups; group++) begin
          symbol_partial[group] <= group_sum(symbol_terms, group);
          half_partial[group] <= group_sum(half_terms, group);
          first_symbol_partial[group] <= group_sum(first_symbol_terms, group);
          first_half_partial[group] <= group_sum(first_half_terms, group);
        end
      end
    end

    // UW symbol 63 pairs with the current symbol
    assign current_symbol = MetricWidth'(term(
        current_i[phase], UwPattern[uw_select][1]
    )) + MetricWidth'(term(
        current_q[phase], UwPattern[uw_select][0]
    ));
    assign current_half = MetricWidth'(term(current_i[phase], !UwPattern[uw_select][0]));

    // Running sums over the first three words
    always_ff @(posedge clk_i) begin
      if (step[3]) begin
        symbol_sum <= current_symbol + word_sum(symbol_partial);
        half_sum <= current_half + word_sum(half_partial);
        first_symbol_sum <= word_sum(first_symbol_partial);
        first_half_sum <= word_sum(first_half_partial);
      end else if (|step[5:4]) begin
        symbol_sum <= symbol_sum + word_sum(symbol_partial);
        half_sum <= half_sum + word_sum(half_partial);
        first_symbol_sum <= first_symbol_sum + word_sum(first_symbol_partial);
        first_half_sum <= first_half_sum + word_sum(first_half_partial);
      end
    end

    // Last word into the metrics
    always_ff @(posedge clk_i) begin
      if (step[6]) begin
        metric_symbol_o[phase] <= symbol_sum + word_sum(symbol_partial);
        metric_half_o[phase] <= half_sum + word_sum(half_partial);
        first_symbol_o[phase] <= first_symbol_sum + word_sum(first_symbol_partial);
        first_half_o[phase] <= first_half_sum + word_sum(first_half_partial);
      end
    end
  end

endmodule
