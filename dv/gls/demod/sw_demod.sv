// Demodulator netlist behind the interfaces of the RTL unit, for the unit bench

module sw_demod #(
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    sw_issue_if.sink    issue,
    sw_symbol_if.source symbol
);

  \sw_demod$sw_bdm_top.u_demod u_netlist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .\issue.valid     (issue.valid),
      .\issue.channel   (issue.channel),
      .\issue.first     (issue.first),
      .\issue.flush     (issue.flush),
      .\issue.base_count (issue.base_count),
      .\issue.samples   (issue.samples),
      .\issue.init      (issue.init),
      .\issue.ctx       (issue.ctx),
      .\symbol.valid    (symbol.valid),
      .\symbol.channel  (symbol.channel),
      .\symbol.symbol   (symbol.symbol)
  );

endmodule
