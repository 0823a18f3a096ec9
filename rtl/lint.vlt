`verilator_config

// Specification constants that the RTL does not need, kept in the package for the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sw_pkg.sv"

// Checkers look back over the demodulator's fixed 38-cycle latency on purpose
lint_off -rule TICKCOUNT -file "*rtl/chk/*"

// Checkers take whole records and parameters and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*"
lint_off -rule UNUSEDPARAM -file "*rtl/chk/*"

// The macro choice is read only when the synthesis build maps RAMs to macros
lint_off -rule UNUSEDPARAM -file "*rtl/common/sw_ram_1r1w.sv" -match "*AlwaysMacro*"
