../../../rtl/issue/nd_core_checker.sv
../../../rtl/issue/nd_core_bind.sv
../../../rtl/issue/nd_operands_checker.sv
../../../rtl/issue/nd_operands_bind.sv
