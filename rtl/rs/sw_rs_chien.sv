// Chien search and Forney evaluation, 8 positions per cycle over the slot words of one codeword.
// The scan runs from the last slot word of the codeword to the first, so group g covers degrees
// 8g to 8g+7 of the padded codeword and exactly one slot word. Error values of data bytes are
// gathered into one correction pattern per word, kept in a double buffer, and the codeword's
// decision goes to the write-back once its last group has been checked.

module sw_rs_chien
  import sw_pkg::*;
  import sw_rs_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      in_valid_i,
    output logic                                                      in_take_o,
    input  logic          [            LocatorTerms-1:0][GfWidth-1:0] in_locator_i,
    input  logic          [          EvaluatorTerms-1:0][GfWidth-1:0] in_evaluator_i,
    input  logic          [             LengthWidth-1:0]              in_length_i,
    input  logic                                                      in_length_ok_i,
    input  codeword_tag_t                                             in_tag_i,
    input  logic          [                         1:0]              buffer_release_i,
    output logic                                                      fix_write_o,
    output logic          [         FixAddressWidth-1:0]              fix_write_address_o,
    output logic          [WordIndexWidth+WordWidth-1:0]              fix_write_data_o,
    output logic                                                      decision_valid_o,
    input  logic                                                      decision_take_i,
    output logic                                                      decision_buffer_o,
    output logic          [           FixIndexWidth-1:0]              decision_fixes_o,
    output logic                                                      decision_success_o,
    output logic          [             LengthWidth-1:0]              decision_count_o,
    output codeword_tag_t                                             decision_tag_o
);

  localparam int unsigned LaneCountWidth = $clog2(ChienLanes + 1);
  localparam int unsigned RootCountWidth = 9;
  localparam int unsigned GroupWidth = WordIndexWidth;

  typedef logic [ChienLanes-1:0][GfWidth-1:0] lanes_t;

  // Codeword facts that travel with every group
  typedef struct packed {
    logic buffer;
    logic [LengthWidth-1:0] length;
    logic length_ok;
    logic [LengthWidth-1:0] degree;
    codeword_tag_t tag;
  } info_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [WordIndexWidth-1:0] word;
    logic [ChienLanes-1:0] in_range;
    logic [ChienLanes-1:0] data;
    info_t info;
  } group_t;

  localparam logic [255:0][GfWidth-1:0] GfInverse = gf_inverse_table();

  // Stepping and lane constants. The evaluator carries the extra factor x^2t of the Forney
  // formula for this syndrome arrangement, so its step depends on t.
  gf_matrix_t locator_step[LocatorTerms];
  gf_matrix_t evaluator_step16[EvaluatorTerms];
  gf_matrix_t evaluator_step8[EvaluatorTerms];
  gf_matrix_t lane_matrix[ChienLanes][LocatorTerms];
  gf_matrix_t lane_shift16[ChienLanes];
  gf_matrix_t lane_shift8[ChienLanes];

  for (genvar j = 0; j < LocatorTerms; j++) begin : g_locator_step
    assign locator_step[j] = gf_matrix(gf_alpha_pow(-ChienLanes * j));
  end
  for (genvar j = 0; j < EvaluatorTerms; j++) begin : g_evaluator_step
    assign evaluator_step16[j] = gf_matrix(gf_alpha_pow(-ChienLanes * (j + 2 * RsTMax)));
    assign evaluator_step8[j]  = gf_matrix(gf_alpha_pow(-ChienLanes * (j + RsTMax)));
  end
  for (genvar m = 0; m < ChienLanes; m++) begin : g_lane
    for (genvar j = 0; j < LocatorTerms; j++) begin : g_term
      assign lane_matrix[m][j] = gf_matrix(gf_alpha_pow(-m * j));
    end
    assign lane_shift16[m] = gf_matrix(gf_alpha_pow(-m * 2 * RsTMax));
    assign lane_shift8[m]  = gf_matrix(gf_alpha_pow(-m * RsTMax));
  end

  // Scan front end
  logic active_q;
  logic [GroupWidth-1:0] groups_left_q;
  logic [WordIndexWidth-1:0] word_q;
  logic first_q;
  logic [2:0] padding_q;
  logic [7:0] kprime_q;
  logic t8_q;
  logic next_buffer_q;
  logic [1:0] buffer_busy_q;
  info_t info_q;
  gf_t locator_q[LocatorTerms];
  gf_t evaluator_q[EvaluatorTerms];
  logic last_group;
  logic start;
  logic [WordIndexWidth-1:0] last_word;
  logic [LengthWidth-1:0] degree;

  assign last_group = active_q && (groups_left_q == '0);
  assign start = in_valid_i && !buffer_busy_q[next_buffer_q] && (!active_q || last_group);
  assign in_take_o = start;
  assign last_word = WordIndexWidth'((in_tag_i.kprime + (in_tag_i.t8 ? 8'd15 : 8'd31)) >> 3);

  always_comb begin
    degree = '0;
    for (int j = 1; j < LocatorTerms; j++) begin
      if (in_locator_i[j] != '0) begin
        degree = LengthWidth'(j);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      next_buffer_q <= 1'b0;
      buffer_busy_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        next_buffer_q <= !next_buffer_q;
      end else if (last_group) begin
        active_q <= 1'b0;
      end
      buffer_busy_q <= (buffer_busy_q & ~buffer_release_i) |
          ((start ? 2'b01 : 2'b00) << next_buffer_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      groups_left_q <= last_word;
      word_q <= last_word;
      first_q <= 1'b1;
      padding_q <= 3'd0 - in_tag_i.kprime[2:0];
      kprime_q <= in_tag_i.kprime;
      t8_q <= in_tag_i.t8;
      info_q <= '{
          buffer: next_buffer_q,
          length: in_length_i,
          length_ok: in_length_ok_i,
          degree: degree,
          tag: in_tag_i
      };
      for (int j = 0; j < LocatorTerms; j++) begin
        locator_q[j] <= in_locator_i[j];
      end
      for (int j = 0; j < EvaluatorTerms; j++) begin
        evaluator_q[j] <= in_evaluator_i[j];
      end
    end else if (active_q) begin
      groups_left_q <= groups_left_q - 1'b1;
      word_q <= word_q - 1'b1;
      first_q <= 1'b0;
      for (int j = 0; j < LocatorTerms; j++) begin
        locator_q[j] <= gf_apply(locator_q[j], locator_step[j]);
      end
      for (int j = 0; j < EvaluatorTerms; j++) begin
        evaluator_q[j] <= gf_apply(evaluator_q[j], t8_q ? evaluator_step8[j] : evaluator_step16[j]);
      end
    end
  end

  // Lane sums, lane m is byte 7-m of the word
  lanes_t locator_sum;
  lanes_t odd_sum;
  lanes_t evaluator_sum;
  group_t group;

  always_comb begin
    for (int m = 0; m < ChienLanes; m++) begin
      gf_t evaluator_raw;
      locator_sum[m] = locator_q[0];
      odd_sum[m] = '0;
      evaluator_raw = evaluator_q[0];
      for (int j = 1; j < LocatorTerms; j++) begin
        gf_t term;
        term = gf_apply(locator_q[j], lane_matrix[m][j]);
        locator_sum[m] = locator_sum[m] ^ term;
        if (j % 2 == 1) begin
          odd_sum[m] = odd_sum[m] ^ term;
        end
      end
      for (int j = 1; j < EvaluatorTerms; j++) begin
        evaluator_raw = evaluator_raw ^ gf_apply(evaluator_q[j], lane_matrix[m][j]);
      end
      evaluator_sum[m] = gf_apply(evaluator_raw, t8_q ? lane_shift8[m] : lane_shift16[m]);
    end
  end

  always_comb begin
    group.first = first_q;
    group.last  = last_group;
    group.word  = word_q;
    group.info  = info_q;
    for (int m = 0; m < ChienLanes; m++) begin
      group.in_range[m] = !first_q || (3'(m) >= padding_q);
      group.data[m] = (word_q < kprime_q[7:3]) ||
          ((word_q == kprime_q[7:3]) && (3'(7 - m) < kprime_q[2:0]));
    end
  end

  // Evaluation stage
  logic c1_valid_q;
  group_t c1_group_q;
  lanes_t c1_locator_q;
  lanes_t c1_odd_q;
  lanes_t c1_evaluator_q;

  // Root and inverse stage
  logic c2_valid_q;
  group_t c2_group_q;
  logic [ChienLanes-1:0] c2_root_q;
  lanes_t c2_evaluator_q;
  lanes_t c2_inverse_q;

  // Forney multiply, two stages
  logic c3_valid_q;
  group_t c3_group_q;
  logic [ChienLanes-1:0] c3_root_q;
  gf_product_t c3_product_q[ChienLanes];
  logic c4_valid_q;
  // The range mask is used up by the root check
  /* verilator lint_off UNUSEDSIGNAL */
  group_t c4_group_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ChienLanes-1:0] c4_root_q;
  lanes_t c4_error_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= active_q;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      c4_valid_q <= c3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_group_q <= group;
    c1_locator_q <= locator_sum;
    c1_odd_q <= odd_sum;
    c1_evaluator_q <= evaluator_sum;

    c2_group_q <= c1_group_q;
    c2_evaluator_q <= c1_evaluator_q;
    for (int m = 0; m < ChienLanes; m++) begin
      c2_root_q[m] <= c1_group_q.in_range[m] && (c1_locator_q[m] == '0);
      c2_inverse_q[m] <= GfInverse[c1_odd_q[m]];
    end

    c3_group_q <= c2_group_q;
    c3_root_q  <= c2_root_q;
    for (int m = 0; m < ChienLanes; m++) begin
      c3_product_q[m] <= gf_clmul(c2_evaluator_q[m], c2_inverse_q[m]);
    end

    c4_group_q <= c3_group_q;
    c4_root_q  <= c3_root_q;
    for (int m = 0; m < ChienLanes; m++) begin
      c4_error_q[m] <= gf_reduce(c3_product_q[m]);
    end
  end

  // Pattern and counts
  logic [WordWidth-1:0] pattern;
  logic [ChienLanes-1:0] fixes;
  logic [LaneCountWidth-1:0] group_roots;
  logic [RootCountWidth-1:0] roots_q;
  logic [RootCountWidth-1:0] roots_total;
  logic [FixIndexWidth-1:0] fix_count_q;
  logic [FixIndexWidth-1:0] fix_count;
  logic fix_write;

  always_comb begin
    pattern = '0;
    group_roots = '0;
    for (int m = 0; m < ChienLanes; m++) begin
      if (fixes[m]) begin
        pattern[8*(7-m)+:8] = c4_error_q[m];
      end
      group_roots = group_roots + LaneCountWidth'(c4_root_q[m]);
    end
  end

  assign fixes = c4_root_q & c4_group_q.data;
  assign fix_count = c4_group_q.first ? '0 : fix_count_q;
  assign roots_total = (c4_group_q.first ? '0 : roots_q) + RootCountWidth'(group_roots);

  // A codeword with more fix words than t cannot succeed, so the extra words are dropped.
  assign fix_write = c4_valid_q && (fixes != '0) && (fix_count != FixIndexWidth'(MaxFixWords));

  assign fix_write_o = fix_write;
  assign fix_write_address_o = {c4_group_q.info.buffer, fix_count[FixAddressWidth-2:0]};
  assign fix_write_data_o = {c4_group_q.word, pattern};

  always_ff @(posedge clk_i) begin
    if (c4_valid_q) begin
      roots_q <= roots_total;
      fix_count_q <= fix_count + FixIndexWidth'(fix_write);
    end
  end

  // Decision
  logic decision_valid_q;
  logic decision_buffer_q;
  logic [FixIndexWidth-1:0] decision_fixes_q;
  logic decision_success_q;
  logic [LengthWidth-1:0] decision_count_q;
  codeword_tag_t decision_tag_q;
  logic decide;
  info_t info;

  assign decide = c4_valid_q && c4_group_q.last;
  assign info   = c4_group_q.info;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
    end else begin
      if (decision_take_i) begin
        decision_valid_q <= 1'b0;
      end
      if (decide) begin
        decision_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      decision_buffer_q <= info.buffer;
      decision_fixes_q <= fix_count + FixIndexWidth'(fix_write);
      decision_success_q <= info.length_ok && (info.degree == info.length) &&
          (roots_total == RootCountWidth'(info.length));
      decision_count_q <= info.length;
      decision_tag_q <= info.tag;
    end
  end

  assign decision_valid_o = decision_valid_q;
  assign decision_buffer_o = decision_buffer_q;
  assign decision_fixes_o = decision_fixes_q;
  assign decision_success_o = decision_success_q;
  assign decision_count_o = decision_count_q;
  assign decision_tag_o = decision_tag_q;

endmodule
