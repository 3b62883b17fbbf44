+incdir+rtl/include
rtl/lib/isl_sync2.v
rtl/lib/isl_reset_sync.v
rtl/lib/isl_bus_sync.v
dv/checkers/isl_bus_sync_checker.sv
dv/unit/bus_sync/tb.sv
