+incdir+rtl/include
+incdir+dv/top
dv/top/isl_pcs_model.sv
dv/top/isl_axi_mem.sv
dv/top/tb_top.sv
