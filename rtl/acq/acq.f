mbt_acq_tables.sv
mbt_fft.sv
mbt_spectrum_accum.sv
mbt_peak_search.sv
mbt_freq_interp.sv
mbt_acq_capture.sv
mbt_acq_plan.sv
mbt_acq_exclusion.sv
mbt_acq_freq.sv
mbt_acq.sv
