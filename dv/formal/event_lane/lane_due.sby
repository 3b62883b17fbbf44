[options]
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_event_lane.vh lane_ram.v isl_evl_fifo.v isl_evl_regs.v isl_event_lane.v
read_verilog -defer -sv -formal -I. lane_order.sv
hierarchy -top lane_order -chparam FIXED_LAG 1
prep -top lane_order

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_event_lane.vh
lane_ram.v
../../../rtl/isl_evl_fifo.v
../../../rtl/isl_evl_regs.v
../../../rtl/isl_event_lane.v
lane_order.sv
