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
// Only the bound checker reads sb_empty until the soft reset, which waits on it, is built.
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_lsu_if.sv" -match "*sb_empty*"
// The debug unit and the debug side of the commit unit are not built yet, so the debug
// interface and the CSR port and watch hits of the commit interface have one end only.
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_debug_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_commit_if.sv" -match "*dbg_csr_*"
lint_off -rule UNUSEDSIGNAL -file "*/pkg/nd_commit_if.sv" -match "*c_watch*"
lint_off -rule UNDRIVEN -file "*/pkg/nd_commit_if.sv" -match "*dbg_csr_*"
