rtl/chk/sw_acq_chk.sv
rtl/chk/sw_acq_step_chk.sv
rtl/chk/sw_acq_spectrum_chk.sv
rtl/chk/sw_acq_peak_chk.sv
