[tasks]
depth3 prove
depth4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -D FORMAL -G Depth=3 sw_fifo.sv sw_formal_fifo_chk.sv sw_formal_fifo.sv --top sw_formal_fifo
depth4: read_slang -D FORMAL -G Depth=4 sw_fifo.sv sw_formal_fifo_chk.sv sw_formal_fifo.sv --top sw_formal_fifo
cover: read_slang -D FORMAL -G Depth=4 sw_fifo.sv sw_formal_fifo_chk.sv sw_formal_fifo.sv --top sw_formal_fifo
prep -top sw_formal_fifo
memory_map

[files]
../rtl/common/sw_fifo.sv
../rtl/chk/sw_formal_fifo_chk.sv
sw_formal_fifo.sv
