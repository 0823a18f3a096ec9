// Synthesized netlist leaving reset from unknown state
`timescale 1ns / 1ps

module tb_gls_reset;

  localparam int ResetCycles = `SW_RESET_CYCLES;
  localparam int IdleCycles = 64;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;

  integer errors = 0;
  integer unknown = 0;
  integer flops = 0;
  integer state_file;

  // Netlist ports, every valid low and every ready high
  `include "gls_dut.vh"

  // Every flop of the netlist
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
    $display("%0d flops, %0d unknown after %0d reset cycles (flops.txt)", flops, unknown,
             ResetCycles);
    rst_n = 1'b1;

    // Idle after reset
    repeat (IdleCycles) begin
      @(negedge clk);
      check_ports();
    end

    if (errors == 0) begin
      $display("PASS every output known at the end of reset and for %0d idle cycles", IdleCycles);
    end else begin
      $display("FAIL %0d unknown output values", errors);
    end
    $finish;
  end

endmodule
