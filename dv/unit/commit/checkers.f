../../../rtl/commit/nd_commit_checker.sv
../../../rtl/commit/nd_commit_bind.sv
