+incdir+rtl/include
rtl/lib/isl_async_fifo.v
rtl/lib/isl_bus_sync.v
rtl/lib/isl_clock_inv.v
rtl/lib/isl_pulse_sync.v
rtl/lib/isl_ram_1r1w.v
rtl/lib/isl_ram_sp.v
rtl/lib/isl_reset_sync.v
rtl/lib/isl_sync2.v
rtl/isl_analysis.v
rtl/isl_axil_slave.v
rtl/isl_capture_packer.v
rtl/isl_cfg_bank.v
rtl/isl_cfg_tag_gate.v
rtl/isl_corr_bin.v
rtl/isl_corr_hash.v
rtl/isl_corr_hist.v
rtl/isl_corr_intake.v
rtl/isl_corr_lane.v
rtl/isl_corr_queue.v
rtl/isl_corr_regs.v
rtl/isl_corr_stats.v
rtl/isl_crc32_x64.v
rtl/isl_desc_fifo.v
rtl/isl_dma.v
rtl/isl_dma_burst.v
rtl/isl_dma_cmpl.v
rtl/isl_dma_regs.v
rtl/isl_dma_wr.v
rtl/isl_evb_queue.v
rtl/isl_event_builder.v
rtl/isl_event_lane.v
rtl/isl_event_merger.v
rtl/isl_evl_fifo.v
rtl/isl_evl_regs.v
rtl/isl_frer.v
rtl/isl_frer_chain.v
rtl/isl_frer_cnt_add.v
rtl/isl_frer_cnt_queue.v
rtl/isl_frer_cnt_wb.v
rtl/isl_frer_counts.v
rtl/isl_frer_csr.v
rtl/isl_frer_lanes.v
rtl/isl_frer_loss.v
rtl/isl_frer_rowbuild.v
rtl/isl_frer_rows.v
rtl/isl_frer_take.v
rtl/isl_frer_terms.v
rtl/isl_frer_verdict.v
rtl/isl_gate_build.v
rtl/isl_gate_frame.v
rtl/isl_gate_hist.v
rtl/isl_gate_left.v
rtl/isl_gate_mirror.v
rtl/isl_gate_mod.v
rtl/isl_gate_phase.v
rtl/isl_gate_step.v
rtl/isl_gate_track.v
rtl/isl_hdr_cmp.v
rtl/isl_hdr_decode.v
rtl/isl_hdr_front.v
rtl/isl_hdr_key.v
rtl/isl_hdr_lookup.v
rtl/isl_hdr_parser.v
rtl/isl_hdr_regs.v
rtl/isl_hdr_result.v
rtl/isl_lat_corr.v
rtl/isl_pk_intake.v
rtl/isl_pk_ledger.v
rtl/isl_port_pipe.v
rtl/isl_port_time.v
rtl/isl_pps.v
rtl/isl_preempt_tracker.v
rtl/isl_pt_context.v
rtl/isl_pt_regs.v
rtl/isl_rb_slice.v
rtl/isl_record_buffer.v
rtl/isl_record_builder.v
rtl/isl_record_close.v
rtl/isl_record_config.v
rtl/isl_record_copier.v
rtl/isl_record_delay.v
rtl/isl_record_join.v
rtl/isl_record_space.v
rtl/isl_record_time.v
rtl/isl_regs.v
rtl/isl_rx_classify.v
rtl/isl_rx_delineate.v
rtl/isl_rx_port.v
rtl/isl_seq_div.v
rtl/isl_servo.v
rtl/isl_shadow_regs.v
rtl/isl_sid_cmd.v
rtl/isl_sid_hash.v
rtl/isl_sid_match.v
rtl/isl_sid_regs.v
rtl/isl_sid_request.v
rtl/isl_staging.v
rtl/isl_stats.v
rtl/isl_stats_acc.v
rtl/isl_stats_cell.v
rtl/isl_stats_events.v
rtl/isl_stats_key.v
rtl/isl_stats_rmw.v
rtl/isl_stream_id.v
rtl/isl_time_base.v
rtl/isl_time_mul.v
rtl/isl_time_step.v
rtl/isl_trg_chain.v
rtl/isl_trg_diff.v
rtl/isl_trg_first.v
rtl/isl_trg_match.v
rtl/isl_trg_regs.v
rtl/isl_trg_segs.v
rtl/isl_trig_in.v
rtl/isl_trigger_seq.v
rtl/isl_tsn_analyzer.v
