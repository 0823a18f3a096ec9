// Berlekamp-Massey in the reformulated inversionless form, which needs one multiply level per
// iteration. A multiply takes two cycles, so two codewords share the cell array: one sits in the
// cell registers while the products of the other are in flight, and each completes an iteration
// every second cycle. A codeword leaves after 2t iterations with its locator and evaluator.

module sw_rs_bm
  import sw_pkg::*;
  import sw_rs_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            load_valid_i,
    output logic                                            load_ready_o,
    input  logic          [  NumSyndromes-1:0][GfWidth-1:0] load_syndromes_i,
    input  codeword_tag_t                                   load_tag_i,
    output logic                                            out_valid_o,
    input  logic                                            out_take_i,
    output logic          [  LocatorTerms-1:0][GfWidth-1:0] out_locator_o,
    output logic          [EvaluatorTerms-1:0][GfWidth-1:0] out_evaluator_o,
    output logic          [   LengthWidth-1:0]              out_length_o,
    output logic                                            out_length_ok_o,
    output codeword_tag_t                                   out_tag_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned KWidth = IterationWidth + 1;

  typedef logic signed [KWidth-1:0] k_t;

  // Cell array
  gf_t  delta [BmCells];
  gf_t  init  [BmCells];
  gf_t  gamma;
  logic swap;
  logic load;

  for (genvar i = 0; i < BmCells; i++) begin : g_cell
    gf_t upper;
    if (i == BmCells - 1) begin : g_top
      assign upper = '0;
    end else begin : g_inner
      assign upper = delta[i+1];
    end

    sw_rs_bm_cell u_cell (
        .clk_i        (clk_i),
        .load_i       (load),
        .init_i       (init[i]),
        .gamma_i      (gamma),
        .discrepancy_i(delta[0]),
        .swap_i       (swap),
        .upper_i      (upper),
        .delta_o      (delta[i])
    );
  end

  // Slot control, slot phase_q is in the cell registers this cycle
  logic phase_q;
  logic load_slot_q;
  logic take_slot_q;
  logic [NumSlots-1:0] busy_q;
  logic [NumSlots-1:0] out_valid_q;
  logic [NumSlots-1:0] t8_q;
  logic [NumSlots-1:0][IterationWidth-1:0] iteration_q;
  gf_t gamma_q[NumSlots];
  k_t k_q[NumSlots];
  codeword_tag_t tag_q[NumSlots];
  logic [IterationWidth-1:0] iterations;
  logic running;
  logic finishing;

  assign iterations = t8_q[phase_q] ? IterationWidth'(RsTMax) : IterationWidth'(NumSyndromes);
  assign running = busy_q[phase_q] && (iteration_q[phase_q] != iterations);
  assign finishing = busy_q[phase_q] && (iteration_q[phase_q] == iterations);
  assign gamma = gamma_q[phase_q];
  assign swap = running && (delta[0] != '0) && !k_q[phase_q][KWidth-1];

  // The other slot is loaded as its products return from the multipliers
  assign load = load_valid_i && (load_slot_q != phase_q) && !busy_q[!phase_q] &&
      !out_valid_q[!phase_q];
  assign load_ready_o = load;

  always_comb begin
    for (int i = 0; i < BmCells; i++) begin
      init[i] = '0;
    end
    for (int i = 0; i < NumSyndromes; i++) begin
      if (!load_tag_i.t8 || i < NumSyndromes / 2) begin
        init[i] = load_syndromes_i[i];
      end
    end
    if (load_tag_i.t8) begin
      init[3*RsTMax/2] = 8'h01;
    end else begin
      init[3*RsTMax] = 8'h01;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      load_slot_q <= 1'b0;
      take_slot_q <= 1'b0;
      busy_q <= '0;
      out_valid_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (running) begin
        iteration_q[phase_q] <= iteration_q[phase_q] + 1'b1;
        if (swap) begin
          gamma_q[phase_q] <= delta[0];
          k_q[phase_q] <= -k_q[phase_q] - k_t'(1);
        end else begin
          k_q[phase_q] <= k_q[phase_q] + k_t'(1);
        end
      end
      if (out_valid_o && out_take_i) begin
        out_valid_q[take_slot_q] <= 1'b0;
        take_slot_q <= !take_slot_q;
      end
      if (finishing) begin
        busy_q[phase_q] <= 1'b0;
        out_valid_q[phase_q] <= 1'b1;
      end
      if (load) begin
        busy_q[!phase_q] <= 1'b1;
        iteration_q[!phase_q] <= '0;
        gamma_q[!phase_q] <= 8'h01;
        k_q[!phase_q] <= '0;
        t8_q[!phase_q] <= load_tag_i.t8;
        tag_q[!phase_q] <= load_tag_i;
        load_slot_q <= !load_slot_q;
      end
    end
  end

  // Result capture
  logic [NumSlots-1:0][LocatorTerms-1:0][GfWidth-1:0] locator_q;
  logic [NumSlots-1:0][EvaluatorTerms-1:0][GfWidth-1:0] evaluator_q;
  logic [NumSlots-1:0][LengthWidth-1:0] length_q;
  logic [NumSlots-1:0] length_ok_q;
  k_t final_k;
  logic [LengthWidth-1:0] t_value;

  assign final_k = k_q[phase_q];
  assign t_value = t8_q[phase_q] ? LengthWidth'(RsTMax / 2) : LengthWidth'(RsTMax);

  // Locator length L = t - k/2, valid only when L <= t, that is k >= 0
  always_ff @(posedge clk_i) begin
    if (finishing) begin
      for (int i = 0; i < LocatorTerms; i++) begin
        if (!t8_q[phase_q]) begin
          locator_q[phase_q][i] <= delta[RsTMax+i];
        end else if (i <= RsTMax / 2) begin
          locator_q[phase_q][i] <= delta[RsTMax/2+i];
        end else begin
          locator_q[phase_q][i] <= '0;
        end
      end
      for (int i = 0; i < EvaluatorTerms; i++) begin
        evaluator_q[phase_q][i] <= (!t8_q[phase_q] || i < RsTMax / 2) ? delta[i] : '0;
      end
      length_q[phase_q] <= t_value - LengthWidth'(final_k[KWidth-1:1]);
      length_ok_q[phase_q] <= !final_k[KWidth-1];
    end
  end

  assign out_valid_o = out_valid_q[take_slot_q];
  assign out_locator_o = locator_q[take_slot_q];
  assign out_evaluator_o = evaluator_q[take_slot_q];
  assign out_length_o = length_q[take_slot_q];
  assign out_length_ok_o = length_ok_q[take_slot_q];
  assign out_tag_o = tag_q[take_slot_q];

endmodule
