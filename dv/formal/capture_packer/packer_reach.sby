[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. isl_defs.vh isl_capture_packer.vh staging_ram.v isl_pk_intake.v isl_pk_ledger.v isl_record_copier.v isl_staging.v isl_capture_packer.v packer_count.sv --top packer_count
prep -top packer_count

[files]
../../../rtl/include/isl_defs.vh
../../../rtl/include/isl_capture_packer.vh
staging_ram.v
../../../rtl/isl_pk_intake.v
../../../rtl/isl_pk_ledger.v
../../../rtl/isl_record_copier.v
../../../rtl/isl_staging.v
../../../rtl/isl_capture_packer.v
packer_count.sv
