// Flat-port wrappers of the units for layout, paths from the repository root
syn/units/pa_frontend_unit.sv
syn/units/pa_code_unit.sv
syn/units/pa_mf_unit.sv
syn/units/pa_fft_unit.sv
syn/units/pa_nc_unit.sv
syn/units/pa_peak_unit.sv
syn/units/pa_ctrl_unit.sv
