[tasks]
channels2 prove
channels4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
channels2: read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_ram_1r1w.sv sw_descriptor_store.sv sw_formal_descriptor_store.sv --top sw_formal_descriptor_store
cover: read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_ram_1r1w.sv sw_descriptor_store.sv sw_formal_descriptor_store.sv --top sw_formal_descriptor_store
channels4: read_slang -D FORMAL -G NumChannels=4 sw_pkg.sv sw_ram_1r1w.sv sw_descriptor_store.sv sw_formal_descriptor_store.sv --top sw_formal_descriptor_store
prep -top sw_formal_descriptor_store
memory_map

[files]
../rtl/pkg/sw_pkg.sv
../rtl/common/sw_ram_1r1w.sv
../rtl/ctrl/sw_descriptor_store.sv
sw_formal_descriptor_store.sv
