[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_trigger_seq.vh isl_trg_first.v isl_trg_segs.v isl_trg_chain.v
read_verilog -defer -sv -formal -I. chain_fire.sv
prep -top chain_fire

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_trigger_seq.vh
../../../rtl/include/isl_trg_order.vh
../../../rtl/include/isl_trg_span.vh
../../../rtl/isl_trg_first.v
../../../rtl/isl_trg_segs.v
../../../rtl/isl_trg_chain.v
chain_fire.sv
