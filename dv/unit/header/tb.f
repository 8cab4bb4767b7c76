-F ../../../rtl/nd_top.f
header_values.c
tb_header.sv
