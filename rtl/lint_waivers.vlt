`verilator_config
// The package holds the whole encoding, and each unit uses only its part of it.
lint_off -rule UNUSEDPARAM -file "*/pkg/nd_pkg.sv"
// Field-extraction functions take a whole syllable and read one field of it.
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_pkg.sv"
// A slot reads only the decoded fields its operators need from e1_op.
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_aslot_if.sv" -match "*e1_op*"
// The clamp of the 32x32 term only bounds the E4 adder; the E4 sum sets the flag.
lint_off -rule UNUSEDSIGNAL -file "*/aslot/nd_aslot.sv" -match "*long_clamped_e3*"
// The core checks its branches against pred_npc; pred_taken serves the fetch checker and testbench.
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_fetch_if.sv" -match "*pred_taken*"
