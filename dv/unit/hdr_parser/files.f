+incdir+rtl/include
rtl/isl_cfg_bank.v
rtl/isl_hdr_regs.v
rtl/isl_hdr_front.v
rtl/isl_hdr_key.v
rtl/isl_hdr_lookup.v
rtl/isl_hdr_cmp.v
rtl/isl_hdr_decode.v
rtl/isl_hdr_result.v
rtl/isl_hdr_parser.v
dv/checkers/isl_hdr_parser_checker.sv
dv/unit/hdr_parser/tb.sv
