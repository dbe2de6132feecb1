// Bound checkers of the mitigation front end, paths from the repository root
dv/mit/sva/pa_mit_check.sv
dv/mit/sva/pa_mit_apb_check.sv
dv/mit/sva/pa_mit_blank_check.sv
dv/mit/sva/pa_mit_notch_check.sv
dv/mit/sva/pa_mit_requant_check.sv
dv/mit/sva/pa_mit_binds.sv
