+incdir+rtl/include
rtl/isl_cfg_bank.v
rtl/isl_pt_context.v
rtl/isl_pt_regs.v
rtl/isl_preempt_tracker.v
dv/checkers/isl_preempt_tracker_checker.sv
dv/unit/preempt_tracker/tb.sv
