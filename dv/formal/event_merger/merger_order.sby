[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_verilog -defer -sv -formal -I. isl_defs.vh isl_event_merger.vh isl_ram_1r1w.v isl_desc_fifo.v isl_event_merger.v
read_verilog -defer -sv -formal -I. merger_order.sv
prep -top merger_order

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_event_merger.vh
../../../rtl/lib/isl_ram_1r1w.v
../../../rtl/isl_desc_fifo.v
../../../rtl/isl_event_merger.v
merger_order.sv
