+incdir+rtl/include
rtl/lib/isl_ram_sp.v
rtl/lib/isl_ram_1r1w.v
dv/models/fakeram7_256x256.v
dv/models/fakeregfile_128x64.v
dv/unit/ram/tb.sv
