[tasks]
channels2 prove
channels4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
channels2: read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_vit_pkg.sv sw_vit_arbiter.sv sw_vit_scheduler.sv sw_formal_vit_chk.sv sw_formal_vit_scheduler.sv --top sw_formal_vit_scheduler
cover: read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_vit_pkg.sv sw_vit_arbiter.sv sw_vit_scheduler.sv sw_formal_vit_chk.sv sw_formal_vit_scheduler.sv --top sw_formal_vit_scheduler
channels4: read_slang -D FORMAL -G NumChannels=4 sw_pkg.sv sw_vit_pkg.sv sw_vit_arbiter.sv sw_vit_scheduler.sv sw_formal_vit_chk.sv sw_formal_vit_scheduler.sv --top sw_formal_vit_scheduler
prep -top sw_formal_vit_scheduler
memory_map

[files]
../rtl/pkg/sw_pkg.sv
../rtl/vit/sw_vit_pkg.sv
../rtl/vit/sw_vit_arbiter.sv
../rtl/vit/sw_vit_scheduler.sv
../rtl/chk/sw_formal_vit_chk.sv
sw_formal_vit_scheduler.sv
