[options]
mode bmc
depth 34
multiclock on

[engines]
abc bmc3

[script]
read_verilog -sv -formal -I. isl_defs.vh isl_sync2.v isl_reset_sync.v isl_async_fifo.v
read_verilog -sv -formal fifo_order.sv
chparam -set STOPS 1 fifo_order
prep -top fifo_order

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/lib/isl_sync2.v
../../../rtl/lib/isl_reset_sync.v
../../../rtl/lib/isl_async_fifo.v
fifo_order.sv
