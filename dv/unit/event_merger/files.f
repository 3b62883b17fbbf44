+incdir+rtl/include
rtl/lib/isl_ram_1r1w.v
rtl/isl_desc_fifo.v
rtl/isl_event_merger.v
dv/models/fakeregfile_128x64.v
dv/checkers/isl_event_merger_checker.sv
dv/unit/event_merger/tb.sv
