[tasks]
width3 prove
width4 prove
width8 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
width3: read_slang -D FORMAL -G Width=3 sw_ingest_arbiter.sv sw_vit_arbiter.sv sw_formal_arbiter_chk.sv sw_formal_arbiter.sv --top sw_formal_arbiter
width4: read_slang -D FORMAL -G Width=4 sw_ingest_arbiter.sv sw_vit_arbiter.sv sw_formal_arbiter_chk.sv sw_formal_arbiter.sv --top sw_formal_arbiter
cover: read_slang -D FORMAL -G Width=4 sw_ingest_arbiter.sv sw_vit_arbiter.sv sw_formal_arbiter_chk.sv sw_formal_arbiter.sv --top sw_formal_arbiter
width8: read_slang -D FORMAL -G Width=8 sw_ingest_arbiter.sv sw_vit_arbiter.sv sw_formal_arbiter_chk.sv sw_formal_arbiter.sv --top sw_formal_arbiter
prep -top sw_formal_arbiter
memory_map

[files]
../rtl/ingest/sw_ingest_arbiter.sv
../rtl/vit/sw_vit_arbiter.sv
../rtl/chk/sw_formal_arbiter_chk.sv
sw_formal_arbiter.sv
