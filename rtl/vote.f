vote/nd_vote_pkg.sv
vote/nd_bucket.sv
vote/nd_fault_log.sv
vote/nd_vote_seq.sv
vote/nd_gen_vote.sv
vote/nd_fault_read.sv
vote/nd_vote.sv
vote/nd_ophold.sv
