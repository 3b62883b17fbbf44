+incdir+rtl/include
rtl/isl_crc32_x64.v
rtl/isl_rx_classify.v
rtl/isl_rx_delineate.v
rtl/isl_rx_port.v
dv/checkers/isl_rx_port_checker.sv
dv/unit/rx_port/tb.sv
