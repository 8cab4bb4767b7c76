// Binds the voting, trap and halt cover points into nd_commit.
bind nd_commit tb_cover_commit u_cover_commit (
    .clk_i(clk_i),
    .rst_ni(core_rst_ni),
    .vote_start_i(vote_start),
    .mismatch_i(mismatch),
    .voted_i(u_vote.vote_tag.valid),
    .third_ok_i(u_vote.third_ok_pair),
    .third_eq_dup_i(u_vote.third_eq_dup),
    .majority_i(u_vote.majority),
    .mark_i(u_vote.mark),
    .outcome_i(u_vote.outcome),
    .request_i(u_vote.request),
    .marks_i({
      u_vote.marks[3] != '0, u_vote.marks[2] != '0, u_vote.marks[1] != '0, u_vote.marks[0] != '0
    }),
    .marks_written_i(u_vote.faultvec_write || u_vote.ground_done_o),
    .log_overflow_i(u_vote.u_log.overflow_q),
    .c_pc_i(io.c_pc),
    .c_next_pc_i(io.c_next_pc),
    .c_fall_pc_i(io.c_fall_pc),
    .c_branch_i(io.c_bop.valid && io.c_bop.opcode inside {OpBr, OpJr, OpCall, OpCallr}),
    .c_ext_i(io.c_ext_pending),
    .loop_end_i(loop_state.end_pc),
    .loop_count_i(io.c_loop_cnt),
    .trap_i(trap),
    .cause_i(io.trap_cause),
    .mcause_i(io.trap_mcause),
    .depth_i(depth),
    .irq_ack_i(io.irq_ack),
    .halted_i(io.halted),
    .reason_i(io.reason)
);
