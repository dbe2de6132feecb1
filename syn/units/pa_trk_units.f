// Flat-port wrappers of the tracker's units for layout, paths from the repository root
syn/units/pa_trk_input_unit.sv
syn/units/pa_trk_lane_unit.sv
syn/units/pa_trk_chanmem_unit.sv
syn/units/pa_trk_code_unit.sv
syn/units/pa_trk_comb_unit.sv
syn/units/pa_trk_record_unit.sv
syn/units/pa_trk_ctrl_unit.sv
