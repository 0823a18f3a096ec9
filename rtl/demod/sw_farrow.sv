// Cubic Lagrange interpolator in Farrow form. One fractional delay mu serves all five
// interpolants of a symbol, so mu/6, mu^2/6 and mu^3/6 are formed once and the interpolants
// then leave one per cycle, interpolant m from samples m to m+3. Each carries its NCO phase
// along for the CORDIC.

module sw_farrow
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           start_i,
    input sample_t [    IssueSamples-1:0] samples_i,
    input logic    [         MuWidth-1:0] mu_i,
    input logic    [CordicPhaseWidth-1:0] phases_i [NumInterp],

    sw_demod_interp_if.source interp
);

  localparam int unsigned CoefWidth = SampleWidth + 5;
  localparam int unsigned ProductWidth = CoefWidth + MuWidth;
  localparam int unsigned SumWidth = ProductWidth + 3;
  // mu/6 in units of 2^-18, which still fits 16 bits
  localparam logic [MuWidth-1:0] OneSixth = 16'd43691;
  localparam int unsigned PowerLsb = MuWidth;
  localparam int unsigned PowerScale = 18;
  localparam int unsigned OutputShift = PowerScale - 2;
  localparam int unsigned StartDelay = 3;
  // The rounding bit sits below the shifted centre sample, so it goes in with an OR
  localparam logic [ProductWidth+2:0] RoundBit = 1 << (OutputShift - 1);

  typedef logic signed [CoefWidth-1:0] coef_t;

  sample_t [IssueSamples-1:0] samples;
  logic [StartDelay-1:0] start_delay;
  logic select_active;
  logic [2:0] select_index;

  logic signed [MuWidth:0] mu_signed;
  logic signed [2*MuWidth:0] sixth_product;
  logic signed [2*MuWidth:0] square_product;
  logic signed [2*MuWidth:0] power2_product;
  logic signed [2*MuWidth:0] power3_product;
  logic [MuWidth-1:0] power[1:3];

  coef_t coef_i[1:3];
  coef_t coef_q[1:3];
  logic signed [SampleWidth-1:0] centre_i[3];
  logic signed [SampleWidth-1:0] centre_q[3];
  logic [CordicPhaseWidth-1:0] phase[4];
  logic [3:0] stage_valid;
  logic [2:0] stage_index[4];

  logic signed [ProductWidth-1:0] product_i[1:3];
  logic signed [ProductWidth-1:0] product_q[1:3];
  logic signed [SumWidth-1:0] partial_i[2];
  logic signed [SumWidth-1:0] partial_q[2];

  // Samples for the symbol
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      samples <= samples_i;
    end
  end

  // Powers of mu, each product spans two stages
  assign mu_signed = $signed({1'b0, mu_i});

  sw_multiplier #(
      .AWidth(MuWidth + 1),
      .BWidth(MuWidth),
      .BSigned(1'b0)
  ) u_sixth (
      .clk_i    (clk_i),
      .a_i      (mu_signed),
      .b_i      (OneSixth),
      .product_o(sixth_product)
  );

  sw_multiplier #(
      .AWidth(MuWidth + 1),
      .BWidth(MuWidth),
      .BSigned(1'b0)
  ) u_square (
      .clk_i    (clk_i),
      .a_i      (mu_signed),
      .b_i      (mu_i),
      .product_o(square_product)
  );

  sw_multiplier #(
      .AWidth(MuWidth + 1),
      .BWidth(MuWidth),
      .BSigned(1'b0)
  ) u_power2 (
      .clk_i    (clk_i),
      .a_i      (mu_signed),
      .b_i      (MuWidth'(sixth_product >>> PowerLsb)),
      .product_o(power2_product)
  );

  sw_multiplier #(
      .AWidth(MuWidth + 1),
      .BWidth(MuWidth),
      .BSigned(1'b0)
  ) u_power3 (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, MuWidth'(square_product >>> PowerLsb)})),
      .b_i      (MuWidth'(sixth_product >>> PowerLsb)),
      .product_o(power3_product)
  );

  always_ff @(posedge clk_i) begin
    power[1] <= MuWidth'(sixth_product >>> PowerLsb);
    power[2] <= MuWidth'(power2_product >>> PowerLsb);
    power[3] <= MuWidth'(power3_product >>> PowerLsb);
  end

  // Interpolant sequencer, started once the powers have settled
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_delay   <= '0;
      select_active <= 1'b0;
      select_index  <= '0;
    end else begin
      start_delay <= {start_delay[StartDelay-2:0], start_i};
      if (start_delay[StartDelay-1]) begin
        select_active <= 1'b1;
        select_index  <= '0;
      end else if (select_active) begin
        select_active <= (select_index != 3'(NumInterp - 1));
        select_index  <= select_index + 1'b1;
      end
    end
  end

  // Coefficients of interpolant m, scaled by 6
  function automatic coef_t coef1(
      input logic signed [SampleWidth-1:0] early, input logic signed [SampleWidth-1:0] centre,
      input logic signed [SampleWidth-1:0] next, input logic signed [SampleWidth-1:0] late);
    return -(coef_t'(early) <<< 1) - coef_t'(centre) - (coef_t'(centre) <<< 1) +
        (coef_t'(next) <<< 2) + (coef_t'(next) <<< 1) - coef_t'(late);
  endfunction

  function automatic coef_t coef2(input logic signed [SampleWidth-1:0] early,
                                  input logic signed [SampleWidth-1:0] centre,
                                  input logic signed [SampleWidth-1:0] next);
    return coef_t'(early) + (coef_t'(early) <<< 1) - (coef_t'(centre) <<< 2) -
        (coef_t'(centre) <<< 1) + coef_t'(next) + (coef_t'(next) <<< 1);
  endfunction

  function automatic coef_t coef3(
      input logic signed [SampleWidth-1:0] early, input logic signed [SampleWidth-1:0] centre,
      input logic signed [SampleWidth-1:0] next, input logic signed [SampleWidth-1:0] late);
    return -coef_t'(early) + coef_t'(centre) + (coef_t'(centre) <<< 1) - coef_t'(next) -
        (coef_t'(next) <<< 1) + coef_t'(late);
  endfunction

  always_ff @(posedge clk_i) begin
    sample_t early;
    sample_t centre;
    sample_t next;
    sample_t late;
    early  = samples[select_index];
    centre = samples[select_index+1];
    next   = samples[select_index+2];
    late   = samples[select_index+3];
    coef_i[1] <= coef1(early.i, centre.i, next.i, late.i);
    coef_i[2] <= coef2(early.i, centre.i, next.i);
    coef_i[3] <= coef3(early.i, centre.i, next.i, late.i);
    coef_q[1] <= coef1(early.q, centre.q, next.q, late.q);
    coef_q[2] <= coef2(early.q, centre.q, next.q);
    coef_q[3] <= coef3(early.q, centre.q, next.q, late.q);
    centre_i[0] <= centre.i;
    centre_q[0] <= centre.q;
    centre_i[1] <= centre_i[0];
    centre_q[1] <= centre_q[0];
    centre_i[2] <= centre_i[1];
    centre_q[2] <= centre_q[1];
    phase[0] <= phases_i[select_index];
    stage_index[0] <= select_index;
    for (int stage = 1; stage < 4; stage++) begin
      phase[stage] <= phase[stage-1];
      stage_index[stage] <= stage_index[stage-1];
    end
  end

  // Coefficient products
  for (genvar term = 1; term <= 3; term++) begin : g_term
    sw_multiplier #(
        .AWidth(CoefWidth),
        .BWidth(MuWidth),
        .BSigned(1'b0)
    ) u_product_i (
        .clk_i    (clk_i),
        .a_i      (coef_i[term]),
        .b_i      (power[term]),
        .product_o(product_i[term])
    );

    sw_multiplier #(
        .AWidth(CoefWidth),
        .BWidth(MuWidth),
        .BSigned(1'b0)
    ) u_product_q (
        .clk_i    (clk_i),
        .a_i      (coef_q[term]),
        .b_i      (power[term]),
        .product_o(product_q[term])
    );
  end

  // Sum in two stages, rounded to two fraction bits
  always_ff @(posedge clk_i) begin
    partial_i[0] <= ((SumWidth'(centre_i[2]) <<< PowerScale) | RoundBit) + SumWidth'(product_i[1]);
    partial_q[0] <= ((SumWidth'(centre_q[2]) <<< PowerScale) | RoundBit) + SumWidth'(product_q[1]);
    partial_i[1] <= SumWidth'(product_i[2]) + SumWidth'(product_i[3]);
    partial_q[1] <= SumWidth'(product_q[2]) + SumWidth'(product_q[3]);
  end

  always_ff @(posedge clk_i) begin
    logic signed [SumWidth-1:0] total_i;
    logic signed [SumWidth-1:0] total_q;
    total_i = partial_i[0] + partial_i[1];
    total_q = partial_q[0] + partial_q[1];
    interp.i <= FarrowWidth'(total_i >>> OutputShift);
    interp.q <= FarrowWidth'(total_q >>> OutputShift);
    interp.phase <= phase[3];
    interp.index <= stage_index[3];
  end

  // Valid follows the selected interpolant through coefficient, product and sum stages
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid  <= '0;
      interp.valid <= 1'b0;
    end else begin
      stage_valid  <= {stage_valid[2:0], select_active};
      interp.valid <= stage_valid[3];
    end
  end

  assign interp.vector = 1'b0;

endmodule
