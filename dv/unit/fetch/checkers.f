../../../rtl/fetch/nd_fetch_checker.sv
../../../rtl/fetch/nd_fetch_bind.sv
