+incdir+rtl/include
rtl/isl_frer_terms.v
rtl/isl_frer_chain.v
rtl/isl_frer_rowbuild.v
rtl/isl_frer_loss.v
rtl/isl_frer_verdict.v
dv/checkers/isl_frer_verdict_checker.sv
dv/unit/frer_verdict/tb.sv
