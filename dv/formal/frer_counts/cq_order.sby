[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_frer.vh isl_frer_cnt.vh isl_frer_cnt_queue.v
read_verilog -defer -sv -formal -I. cq_order.sv
prep -top cq_order

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_frer.vh
../../../rtl/include/isl_frer_cnt.vh
../../../rtl/isl_frer_cnt_queue.v
cq_order.sv
