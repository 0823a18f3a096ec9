// Viterbi decoder netlist behind the interfaces of the RTL unit, for the unit bench

module sw_viterbi
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    sw_soft_if.ring      soft_ring,
    sw_post_if.sink      post,
    sw_header_if.decoder header,
    sw_byte_if.source    decoded
);

  logic [NumChannels*HeaderInfoBits-1:0] header_bits;

  // Synthesis flattens the unpacked header array with channel 0 in the top bits
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_header
    assign header.bits[channel] = header_bits[(NumChannels-1-channel)*HeaderInfoBits+:HeaderInfoBits];
  end

  \sw_viterbi$sw_bdm_top.u_viterbi u_netlist (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .\soft_ring.valid     (soft_ring.valid),
      .\soft_ring.channel   (soft_ring.channel),
      .\soft_ring.data      (soft_ring.data),
      .\soft_ring.room      (soft_ring.room),
      .\post.valid          (post.valid),
      .\post.kind           (post.kind),
      .\post.channel        (post.channel),
      .\post.slot           (post.slot),
      .\post.symbols        (post.symbols),
      .\post.header         (post.header),
      .\post.status         (post.status),
      .\header.ready        (header.ready),
      .\header.bits         (header_bits),
      .\header.take         (header.take),
      .\header.take_channel (header.take_channel),
      .\decoded.valid       (decoded.valid),
      .\decoded.ready       (decoded.ready),
      .\decoded.channel     (decoded.channel),
      .\decoded.slot        (decoded.slot),
      .\decoded.marker      (decoded.marker),
      .\decoded.status      (decoded.status),
      .\decoded.first       (decoded.first),
      .\decoded.last        (decoded.last),
      .\decoded.data        (decoded.data),
      .\decoded.header      (decoded.header),
      .\decoded.slot_free   (decoded.slot_free)
  );

  // Engine activity that the bench measures throughput from
  logic acs_active;
  logic job_valid;
  logic job_ready;
  job_t job;

  assign acs_active = u_netlist.acs_active;
  assign job_valid = u_netlist.job_valid;
  assign job_ready = u_netlist.job_ready;

  always_comb begin
    job = '0;
    job.steps = {
      u_netlist.\job[33] ,
      u_netlist.\job[32] ,
      u_netlist.\job[31] ,
      u_netlist.\job[30] ,
      u_netlist.\job[29] ,
      u_netlist.\job[28]
    };
  end

endmodule
