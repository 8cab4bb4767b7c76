`verilator_config
// The slot reads only opcode, ctl and src2 of the decoded syllable; the
// other fields serve issue and commit.
lint_off -rule UNUSEDSIGNAL -file "*nd_aslot_if.sv" -match "*e1_op*"
