-F ../../rtl/pkg.f
../../rtl/lib/nd_ram_sp.sv
nd_ram_macro_model.sv
tb_top_netlist.sv
