+incdir+rtl/include
+incdir+dv/top
+incdir+dv/top_anl
-f rtl/isl_tsn_analyzer.f
-f dv/models/models.f
dv/checkers/isl_async_fifo_checker.sv
dv/checkers/isl_bus_sync_checker.sv
dv/checkers/isl_capture_packer_checker.sv
dv/checkers/isl_dma_checker.sv
dv/checkers/isl_event_builder_checker.sv
dv/checkers/isl_event_lane_checker.sv
dv/checkers/isl_event_merger_checker.sv
dv/checkers/isl_frer_verdict_checker.sv
dv/checkers/isl_frer_checker.sv
dv/checkers/isl_frer_counts_checker.sv
dv/checkers/isl_gate_mirror_checker.sv
dv/checkers/isl_hdr_parser_checker.sv
dv/checkers/isl_lat_corr_checker.sv
dv/checkers/isl_preempt_tracker_checker.sv
dv/checkers/isl_rb_slice_checker.sv
dv/checkers/isl_record_builder_checker.sv
dv/checkers/isl_regs_checker.sv
dv/checkers/isl_rx_port_checker.sv
dv/checkers/isl_cfg_tag_gate_checker.sv
dv/checkers/isl_stats_checker.sv
dv/checkers/isl_stream_id_checker.sv
dv/checkers/isl_time_base_checker.sv
dv/checkers/isl_trigger_seq_checker.sv
dv/top/isl_pcs_model.sv
dv/top/isl_axi_mem.sv
dv/top_anl/tb_anl.sv
