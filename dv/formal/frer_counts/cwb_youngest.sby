[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_frer.vh isl_frer_cnt.vh isl_frer_cnt_wb.v
read_verilog -defer -sv -formal -I. cwb_youngest.sv
prep -top cwb_youngest

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_frer.vh
../../../rtl/include/isl_frer_cnt.vh
../../../rtl/isl_frer_cnt_wb.v
cwb_youngest.sv
