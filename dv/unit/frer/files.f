+incdir+rtl/include
rtl/lib/isl_ram_sp.v
dv/models/fakeram7_256x256.v
rtl/isl_frer_terms.v
rtl/isl_frer_chain.v
rtl/isl_frer_rowbuild.v
rtl/isl_frer_loss.v
rtl/isl_frer_verdict.v
rtl/isl_frer_cnt_add.v
rtl/isl_frer_cnt_queue.v
rtl/isl_frer_cnt_wb.v
rtl/isl_frer_counts.v
rtl/isl_frer_rows.v
rtl/isl_frer_lanes.v
rtl/isl_frer_take.v
rtl/isl_frer_csr.v
rtl/isl_frer.v
dv/checkers/isl_frer_verdict_checker.sv
dv/checkers/isl_frer_checker.sv
dv/checkers/isl_frer_counts_checker.sv
dv/unit/frer/tb.sv
