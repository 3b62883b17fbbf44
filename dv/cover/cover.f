+incdir+rtl/include
dv/cover/isl_record_cover.sv
dv/cover/isl_gate_cover.sv
dv/cover/isl_trigger_cover.sv
dv/cover/isl_frer_cover.sv
dv/cover/isl_corr_cover.sv
dv/cover/isl_reset_cover.sv
