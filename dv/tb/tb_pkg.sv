// Spreadwing-BDM top-level testbench classes

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off ZERODLY
package tb_pkg;


  `include "tb_coding.svh"
  `include "tb_burst.svh"
  `include "tb_channel.svh"
  `include "tb_bus.svh"
  `include "tb_check.svh"
  `include "tb_env.svh"
  `include "tb_tests_load.svh"
  `include "tb_tests.svh"

endpackage
