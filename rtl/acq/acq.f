rtl/acq/sw_acq_pkg.sv
rtl/acq/sw_acq_fft_stage.sv
rtl/acq/sw_acq_fft.sv
rtl/acq/sw_acq_peak.sv
rtl/acq/sw_acq_spectrum.sv
rtl/acq/sw_acq_step.sv
rtl/acq/sw_acq.sv
