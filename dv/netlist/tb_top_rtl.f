-F ../../rtl/nd_top.f
tb_top_netlist.sv
