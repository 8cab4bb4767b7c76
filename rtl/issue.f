issue/nd_core_pkg.sv
issue/nd_decode.sv
issue/nd_issue.sv
issue/nd_scoreboard.sv
issue/nd_replay.sv
issue/nd_regfile.sv
issue/nd_accfile.sv
issue/nd_bypass.sv
issue/nd_dup_fwd.sv
issue/nd_operands.sv
issue/nd_bslot.sv
issue/nd_dbg_state.sv
issue/nd_core.sv
