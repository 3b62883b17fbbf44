+incdir+rtl/include
rtl/lib/isl_ram_sp.v
dv/models/fakeram7_256x256.v
rtl/isl_dma_regs.v
rtl/isl_dma_burst.v
rtl/isl_dma_cmpl.v
rtl/isl_dma_wr.v
rtl/isl_dma.v
dv/checkers/isl_dma_checker.sv
dv/unit/dma/tb.sv
