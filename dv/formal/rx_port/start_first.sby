[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_rx_port.vh isl_crc32_x64.v isl_rx_classify.v isl_rx_delineate.v isl_rx_port.v
read_verilog -defer -sv -formal -I. start_first.sv
prep -top start_first
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_rx_port.vh
../../../rtl/isl_crc32_x64.v
../../../rtl/isl_rx_classify.v
../../../rtl/isl_rx_delineate.v
../../../rtl/isl_rx_port.v
start_first.sv
