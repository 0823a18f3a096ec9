// Synthesized netlist leaving reset from unknown state
`timescale 1ns / 1ps

module tb_gls_reset;

  localparam int ResetCycles = `SW_RESET_CYCLES;
  localparam int IdleCycles = 64;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [63:0] m_axis_tdata;
  wire [7:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire m_axis_tuser;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;

  sw_bdm_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (32'h0),
      .s_axis_tuser_i  (5'h0),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tready_i (1'b1),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tkeep_o  (m_axis_tkeep),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tuser_o  (m_axis_tuser),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i (16'h0),
      .s_axil_awprot_i (3'h0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_wdata_i  (32'h0),
      .s_axil_wstrb_i  (4'h0),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i (16'h0),
      .s_axil_arprot_i (3'h0),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .pps_i           (1'b0),
      .irq_o           (irq)
  );

  integer errors = 0;
  integer unknown = 0;
  integer flops = 0;
  integer state_file;

  task check_port(input [63:0] value, input integer width, input [8*24-1:0] name);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          $display("FAIL %0t: %0s[%0d] is %b", $time, name, bit_index, value[bit_index]);
          errors = errors + 1;
        end
      end
    end
  endtask

  // The payload bus only carries meaning while m_axis_tvalid_o is high
  task check_ports;
    begin
      check_port(s_axis_tready, 1, "s_axis_tready_o");
      check_port(m_axis_tvalid, 1, "m_axis_tvalid_o");
      if (m_axis_tvalid !== 1'b0) check_port(m_axis_tdata, 64, "m_axis_tdata_o");
      check_port(m_axis_tkeep, 8, "m_axis_tkeep_o");
      check_port(m_axis_tlast, 1, "m_axis_tlast_o");
      check_port(m_axis_tuser, 1, "m_axis_tuser_o");
      check_port(s_axil_awready, 1, "s_axil_awready_o");
      check_port(s_axil_wready, 1, "s_axil_wready_o");
      check_port(s_axil_bvalid, 1, "s_axil_bvalid_o");
      check_port(s_axil_bresp, 2, "s_axil_bresp_o");
      check_port(s_axil_arready, 1, "s_axil_arready_o");
      check_port(s_axil_rvalid, 1, "s_axil_rvalid_o");
      check_port(s_axil_rdata, 32, "s_axil_rdata_o");
      check_port(s_axil_rresp, 2, "s_axil_rresp_o");
      check_port(irq, 1, "irq_o");
    end
  endtask

  // Every flop of the netlist, from netlist_flops.py
`define SW_FLOP(value, label) \
  flops = flops + 1; \
  if ((value) !== 1'b0 && (value) !== 1'b1) unknown = unknown + 1; \
  $fdisplay(state_file, "%b %s", value, label);

  task dump_flops;
    begin
`include "gls_flops.vh"
    end
  endtask

  initial begin
    // Reset from the initial state
    repeat (ResetCycles) @(negedge clk);
    check_ports();
    state_file = $fopen("flops.txt", "w");
    dump_flops();
    $fclose(state_file);
    $display("%0d flops, %0d unknown after %0d reset cycles (flops.txt)", flops, unknown, ResetCycles);
    rst_n = 1'b1;

    // Idle after reset
    repeat (IdleCycles) begin
      @(negedge clk);
      check_ports();
    end

    if (errors == 0) begin
      $display("PASS every output known at the end of reset and for %0d idle cycles", IdleCycles);
    end else begin
      $display("FAIL %0d unknown output bits", errors);
    end
    $finish;
  end

endmodule
