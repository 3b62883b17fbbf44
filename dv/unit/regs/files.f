+incdir+rtl/include
rtl/isl_axil_slave.v
rtl/isl_shadow_regs.v
rtl/isl_regs.v
dv/checkers/isl_regs_checker.sv
dv/unit/regs/tb.sv
