../../../rtl/issue/nd_core_checker.sv
../../../rtl/issue/nd_core_bind.sv
