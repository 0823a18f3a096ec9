rtl/demod/sw_demod_interp_if.sv
rtl/demod/sw_demod_rotated_if.sv
rtl/demod/sw_demod_measure_if.sv
rtl/demod/sw_carrier_nco.sv
rtl/demod/sw_farrow.sv
rtl/demod/sw_cordic.sv
rtl/demod/sw_esn0.sv
rtl/demod/sw_esn0_predict.sv
rtl/demod/sw_carrier_loop.sv
rtl/demod/sw_timing_loop.sv
rtl/demod/sw_lock_detector.sv
rtl/demod/sw_esn0_moments.sv
rtl/demod/sw_esn0_preamble.sv
rtl/demod/sw_soft_quantizer.sv
rtl/demod/sw_demod.sv
