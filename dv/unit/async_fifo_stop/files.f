+incdir+rtl/include
rtl/lib/isl_sync2.v
rtl/lib/isl_reset_sync.v
rtl/lib/isl_async_fifo.v
dv/checkers/isl_async_fifo_checker.sv
dv/unit/async_fifo_stop/tb.sv
