../../../rtl/bus/nd_axi_checker.sv
../../../rtl/bus/nd_axi_fifo_checker.sv
../../../rtl/bus/nd_axi_slv_checker.sv
../../../rtl/bus/nd_axi_bind.sv
