rtl/ingest/sw_ingest_arbiter.sv
rtl/ingest/sw_ingest_issue.sv
rtl/ingest/sw_ingest.sv
