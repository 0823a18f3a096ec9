[tasks]
channels2 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
channels2: read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_ctrl_pkg.sv sw_fifo.sv sw_report_formatter.sv sw_formal_formatter_chk.sv sw_formal_report_formatter.sv --top sw_formal_report_formatter
cover: read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_ctrl_pkg.sv sw_fifo.sv sw_report_formatter.sv sw_formal_formatter_chk.sv sw_formal_report_formatter.sv --top sw_formal_report_formatter
prep -top sw_formal_report_formatter
memory_map

[files]
../rtl/pkg/sw_pkg.sv
../rtl/ctrl/sw_ctrl_pkg.sv
../rtl/common/sw_fifo.sv
../rtl/ctrl/sw_report_formatter.sv
../rtl/chk/sw_formal_formatter_chk.sv
sw_formal_report_formatter.sv
