[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_record_builder.vh isl_record_time.v isl_record_delay.v
read_verilog -defer -sv -formal -I. end_after_lat.sv
prep -top end_after_lat
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_record_builder.vh
../../../rtl/isl_record_time.v
../../../rtl/isl_record_delay.v
end_after_lat.sv
