// Bound checkers of the tracker units, paths from the repository root
dv/trk/sva/pa_trk_input_sva.sv
dv/trk/sva/pa_trk_chanmem_sva.sv
dv/trk/sva/pa_trk_lane_sva.sv
dv/trk/sva/pa_trk_code_sva.sv
dv/trk/sva/pa_trk_comb_sva.sv
dv/trk/sva/pa_trk_record_sva.sv
dv/trk/sva/pa_trk_ctrl_sva.sv
