bus/nd_axi_fifo.sv
bus/nd_axi_slv.sv
bus/nd_axi_mst.sv
