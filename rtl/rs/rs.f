rtl/rs/sw_rs_pkg.sv
rtl/rs/sw_rs_syndrome.sv
rtl/rs/sw_rs_fetch.sv
rtl/rs/sw_rs_bm_cell.sv
rtl/rs/sw_rs_bm.sv
rtl/rs/sw_rs_chien.sv
rtl/rs/sw_rs_writeback.sv
rtl/rs/sw_rs_decoder.sv
