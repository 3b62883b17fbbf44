[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_hdr_parser.vh isl_hdr_parser.v isl_hdr_regs.v isl_hdr_front.v isl_hdr_key.v isl_hdr_lookup.v isl_hdr_cmp.v isl_hdr_decode.v isl_hdr_result.v isl_cfg_bank.v
read_verilog -defer -sv -formal -I. ph_after_end.sv
prep -top ph_after_end
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_hdr_parser.vh
../../../rtl/isl_hdr_parser.v
../../../rtl/isl_hdr_regs.v
../../../rtl/isl_hdr_front.v
../../../rtl/isl_hdr_key.v
../../../rtl/isl_hdr_lookup.v
../../../rtl/isl_hdr_cmp.v
../../../rtl/isl_hdr_decode.v
../../../rtl/isl_hdr_result.v
../../../rtl/isl_cfg_bank.v
ph_after_end.sv
