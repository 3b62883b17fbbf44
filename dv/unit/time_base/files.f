+incdir+rtl/include
+incdir+dv/unit/time_base
rtl/lib/isl_sync2.v
rtl/lib/isl_reset_sync.v
rtl/lib/isl_clock_inv.v
rtl/isl_seq_div.v
rtl/isl_time_mul.v
rtl/isl_pps.v
rtl/isl_servo.v
rtl/isl_time_step.v
rtl/isl_time_base.v
rtl/isl_port_time.v
dv/checkers/isl_time_base_checker.sv
dv/unit/time_base/tb.sv
