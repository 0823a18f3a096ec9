// Reed-Solomon decoder netlist behind the interfaces of the RTL unit, for the unit bench

module sw_rs_decoder #(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned MaxDepth = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
          sw_byte_if.sink      decoded,
          sw_report_if.decoder report
);

  \sw_rs_decoder$sw_bdm_top.u_rs_decoder u_netlist (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .\decoded.valid          (decoded.valid),
      .\decoded.ready          (decoded.ready),
      .\decoded.channel        (decoded.channel),
      .\decoded.slot           (decoded.slot),
      .\decoded.marker         (decoded.marker),
      .\decoded.status         (decoded.status),
      .\decoded.first          (decoded.first),
      .\decoded.last           (decoded.last),
      .\decoded.data           (decoded.data),
      .\decoded.header         (decoded.header),
      .\decoded.slot_free      (decoded.slot_free),
      .\report.valid           (report.valid),
      .\report.ready           (report.ready),
      .\report.channel         (report.channel),
      .\report.slot            (report.slot),
      .\report.status          (report.status),
      .\report.corrected       (report.corrected),
      .\report.read_valid      (report.read_valid),
      .\report.read_ready      (report.read_ready),
      .\report.read_channel    (report.read_channel),
      .\report.read_address    (report.read_address),
      .\report.data_valid      (report.data_valid),
      .\report.data            (report.data),
      .\report.release_valid   (report.release_valid),
      .\report.release_channel (report.release_channel)
  );

endmodule
