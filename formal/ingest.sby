[tasks]
issue prove
ring
cover

[options]
prove: mode prove
ring: mode bmc
ring: depth 28
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
ring: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -G NumChannels=2 sw_pkg.sv sw_demod_pkg.sv sw_fsync_pkg.sv sw_ctx_pkg.sv sw_cfg_if.sv sw_acq_if.sv sw_issue_if.sv sw_writeback_if.sv sw_soft_if.sv sw_header_if.sv sw_descriptor_if.sv sw_event_if.sv sw_ram_sp.sv sw_ram_1r1w.sv sw_ingest_arbiter.sv sw_ingest_issue.sv sw_ingest.sv sw_formal_ingest.sv --top sw_formal_ingest
prep -top sw_formal_ingest
memory_map
issue: chformal -remove c:*a_fill_* c:*a_no_overwrite*

[files]
../rtl/pkg/sw_pkg.sv
../rtl/pkg/sw_demod_pkg.sv
../rtl/pkg/sw_fsync_pkg.sv
../rtl/pkg/sw_ctx_pkg.sv
../rtl/if/sw_cfg_if.sv
../rtl/if/sw_acq_if.sv
../rtl/if/sw_issue_if.sv
../rtl/if/sw_writeback_if.sv
../rtl/if/sw_soft_if.sv
../rtl/if/sw_header_if.sv
../rtl/if/sw_descriptor_if.sv
../rtl/if/sw_event_if.sv
stub/sw_ram_sp.sv
../rtl/common/sw_ram_1r1w.sv
../rtl/ingest/sw_ingest_arbiter.sv
../rtl/ingest/sw_ingest_issue.sv
../rtl/ingest/sw_ingest.sv
sw_formal_ingest.sv
