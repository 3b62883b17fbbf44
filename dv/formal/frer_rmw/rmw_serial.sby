[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I. isl_defs.vh isl_frer.vh isl_frer_cnt.vh frer_small.vh counts_free.v isl_ram_sp.v isl_frer_rows.v isl_frer_lanes.v isl_frer_take.v isl_frer_terms.v isl_frer_chain.v isl_frer_rowbuild.v isl_frer_loss.v isl_frer_verdict.v isl_frer_csr.v isl_frer.v rmw_serial.sv --top rmw_serial
prep -top rmw_serial
memory_map
cd rmw_serial
connect -set u_frer.u_rows.m_walk 1'0
cd ..
cutpoint w:u_frer.u_verdict.m_wr_row w:u_frer.u_verdict.m_wr_tmo
opt -fast

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_frer.vh
../../../rtl/include/isl_frer_cnt.vh
frer_small.vh
counts_free.v
../../../rtl/lib/isl_ram_sp.v
../../../rtl/isl_frer_rows.v
../../../rtl/isl_frer_lanes.v
../../../rtl/isl_frer_take.v
../../../rtl/isl_frer_terms.v
../../../rtl/isl_frer_chain.v
../../../rtl/isl_frer_rowbuild.v
../../../rtl/isl_frer_loss.v
../../../rtl/isl_frer_verdict.v
../../../rtl/isl_frer_csr.v
../../../rtl/isl_frer.v
rmw_serial.sv
