+incdir+rtl/include
rtl/lib/isl_ram_1r1w.v
rtl/lib/isl_ram_sp.v
rtl/isl_desc_fifo.v
rtl/isl_event_merger.v
rtl/isl_staging.v
rtl/isl_record_copier.v
rtl/isl_pk_intake.v
rtl/isl_pk_ledger.v
rtl/isl_capture_packer.v
dv/models/fakeregfile_128x64.v
dv/models/fakeram7_256x256.v
dv/checkers/isl_event_merger_checker.sv
dv/checkers/isl_capture_packer_checker.sv
dv/integ/lane_notice/tb.sv
