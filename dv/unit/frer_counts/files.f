+incdir+rtl/include
rtl/lib/isl_ram_sp.v
dv/models/fakeram7_256x256.v
rtl/isl_frer_cnt_queue.v
rtl/isl_frer_cnt_wb.v
rtl/isl_frer_cnt_add.v
rtl/isl_frer_counts.v
dv/checkers/isl_frer_counts_checker.sv
dv/unit/frer_counts/tb.sv
