+incdir+rtl/include
rtl/isl_staging.v
rtl/isl_record_copier.v
rtl/isl_pk_intake.v
rtl/isl_pk_ledger.v
rtl/isl_capture_packer.v
rtl/lib/isl_ram_sp.v
dv/models/fakeram7_256x256.v
dv/checkers/isl_capture_packer_checker.sv
dv/unit/capture_packer/tb.sv
