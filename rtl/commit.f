commit/nd_commit_pkg.sv
commit/nd_fdc.sv
commit/nd_trf.sv
commit/nd_unchecked.sv
commit/nd_csr.sv
commit/nd_except.sv
commit/nd_commit.sv
