+incdir+rtl/include
rtl/lib/isl_ram_sp.v
rtl/isl_record_buffer.v
rtl/isl_record_space.v
rtl/isl_record_time.v
rtl/isl_record_config.v
rtl/isl_record_delay.v
rtl/isl_record_join.v
rtl/isl_record_close.v
rtl/isl_record_builder.v
rtl/isl_cfg_bank.v
rtl/isl_hdr_regs.v
rtl/isl_hdr_front.v
rtl/isl_hdr_key.v
rtl/isl_hdr_lookup.v
rtl/isl_hdr_cmp.v
rtl/isl_hdr_decode.v
rtl/isl_hdr_result.v
rtl/isl_hdr_parser.v
dv/models/fakeram7_256x256.v
dv/checkers/isl_record_builder_checker.sv
dv/unit/record_builder/tb.sv
