../../../rtl/vote/nd_vote_checker.sv
../../../rtl/vote/nd_vote_bind.sv
