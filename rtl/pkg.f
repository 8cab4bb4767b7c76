pkg/nd_pkg.sv
lib/nd_secded_pkg.sv
pkg/nd_fetch_if.sv
pkg/nd_aslot_if.sv
pkg/nd_lsu_if.sv
pkg/nd_commit_if.sv
pkg/nd_vote_if.sv
pkg/nd_debug_if.sv
pkg/nd_tcm_if.sv
pkg/nd_ext_if.sv
