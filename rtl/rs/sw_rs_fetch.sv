// Reads the syndromes of each codeword of a finished burst and hands them to Berlekamp-Massey.
// The syndromes are scaled by alpha^(i*d) as if d zero bytes followed the codeword, with d chosen
// to make k'+2t+d a multiple of 8, so the Chien search lands on whole slot words.

module sw_rs_fetch
  import sw_pkg::DepthWidth;
  import sw_rs_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8,
    localparam int unsigned ChannelBits = $clog2(NumChannels),
    localparam int unsigned DepthBits = $clog2(MaxDepth),
    localparam int unsigned RowBits = ChannelBits + DepthBits
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             job_valid_i,
    input  decode_job_t                      job_i,
    output logic                             job_pop_o,
    output logic                             fetch_o,
    output logic          [     RowBits-1:0] fetch_row_o,
    input  logic          [SyndromeBits-1:0] fetch_syndromes_i,
    output logic                             load_valid_o,
    input  logic                             load_ready_i,
    output logic          [SyndromeBits-1:0] load_syndromes_o,
    output codeword_tag_t                    load_tag_o
);

  localparam int unsigned NumShifts = WordBytes;

  // Padding constants
  gf_matrix_t pad_matrix[NumSyndromes][NumShifts];
  for (genvar i = 0; i < NumSyndromes; i++) begin : g_pad_row
    for (genvar d = 0; d < NumShifts; d++) begin : g_pad_shift
      assign pad_matrix[i][d] = gf_matrix(gf_alpha_pow(i * d));
    end
  end

  logic active_q;
  decode_job_t job_q;
  logic [DepthBits-1:0] codeword_q;
  logic pending_q;
  logic load_valid_q;
  logic [SyndromeBits-1:0] load_syndromes_q;
  codeword_tag_t load_tag_q;
  logic last_codeword;
  logic [2:0] padding;
  logic [NumSyndromes-1:0][GfWidth-1:0] raw;
  logic [NumSyndromes-1:0][GfWidth-1:0] padded;

  assign job_pop_o = !active_q && job_valid_i;
  assign fetch_o = active_q && !pending_q && !load_valid_q;
  assign fetch_row_o = {job_q.channel[ChannelBits-1:0], codeword_q};
  assign last_codeword = (codeword_q == job_q.depth_m1[DepthBits-1:0]);

  // n' = k' + 2t has the same low three bits as k'
  assign padding = 3'd0 - job_q.kprime[2:0];
  assign raw = fetch_syndromes_i;

  always_comb begin
    for (int i = 0; i < NumSyndromes; i++) begin
      padded[i] = gf_apply(raw[i], pad_matrix[i][padding]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      pending_q <= 1'b0;
      load_valid_q <= 1'b0;
      codeword_q <= '0;
    end else begin
      pending_q <= fetch_o;
      if (job_pop_o) begin
        active_q   <= 1'b1;
        codeword_q <= '0;
      end
      if (load_valid_q && load_ready_i) begin
        load_valid_q <= 1'b0;
      end
      if (pending_q) begin
        load_valid_q <= 1'b1;
        codeword_q   <= codeword_q + 1'b1;
        if (last_codeword) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop_o) begin
      job_q <= job_i;
    end
    if (pending_q) begin
      load_syndromes_q <= padded;
      load_tag_q <= '{
          channel: job_q.channel,
          codeword: DepthWidth'(codeword_q),
          last: last_codeword,
          t8: job_q.t8,
          kprime: job_q.kprime,
          slot: job_q.slot
      };
    end
  end

  assign load_valid_o = load_valid_q;
  assign load_syndromes_o = load_syndromes_q;
  assign load_tag_o = load_tag_q;

endmodule
