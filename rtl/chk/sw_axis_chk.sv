// AXI4-Stream master rules of the report output

module sw_axis_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        tvalid,
    input logic        tready,
    input logic [63:0] tdata,
    input logic [ 7:0] tkeep,
    input logic        tlast,
    input logic        tuser
);

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tvalid);

  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));

  // Bytes are packed from lane 0, and only a burst's last beat may be partial
  a_keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid |-> tkeep[0] && (((tkeep + 8'd1) & tkeep) == 8'd0));
  a_keep_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && (tuser || !tlast) |-> tkeep == 8'hFF);

  // Four report beats open every burst
  logic [2:0] report_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_beat <= '0;
    end else if (tvalid && tready) begin
      if (tlast) begin
        report_beat <= '0;
      end else if (report_beat != 3'd4) begin
        report_beat <= report_beat + 1'b1;
      end
    end
  end

  a_report_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid |-> tuser == (report_beat < 3'd4));
  a_last_after_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && tlast |-> report_beat >= 3'd3);

endmodule

bind sw_report_formatter sw_axis_chk u_axis_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .tvalid(m_axis_tvalid_o),
    .tready(m_axis_tready_i),
    .tdata (m_axis_tdata_o),
    .tkeep (m_axis_tkeep_o),
    .tlast (m_axis_tlast_o),
    .tuser (m_axis_tuser_o)
);
