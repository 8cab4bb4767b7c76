fetch/nd_itcm.sv
fetch/nd_aligner.sv
fetch/nd_btb.sv
fetch/nd_hwloop.sv
fetch/nd_fetch.sv
