+incdir+rtl/include
+incdir+dv/top
-f rtl/isl_tsn_analyzer.f
-f dv/models/models.f
dv/checkers/isl_async_fifo_checker.sv
dv/checkers/isl_bus_sync_checker.sv
dv/checkers/isl_capture_packer_checker.sv
dv/checkers/isl_dma_checker.sv
dv/checkers/isl_event_merger_checker.sv
dv/checkers/isl_rb_slice_checker.sv
dv/checkers/isl_record_builder_checker.sv
dv/checkers/isl_regs_checker.sv
dv/checkers/isl_rx_port_checker.sv
dv/checkers/isl_cfg_tag_gate_checker.sv
dv/checkers/isl_time_base_checker.sv
dv/top/isl_pcs_model.sv
dv/top/isl_axi_mem.sv
dv/top/tb_top.sv
