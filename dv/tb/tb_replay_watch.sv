// Follows tagged bundles through E1 to show replay entries still waiting at a debug halt.
module tb_replay_watch
  import nd_pkg::*;
(
    input logic clk_i
);

  // SETTINGS
  // +REPLAY_TAGS=SLOT,BASE names the arithmetic slot whose ALU result tags
  // bundles in E1: a result BASE + n with n from 1 to 255 is bundle n of
  // the program's numbering. +REPLAY_WAITING=N requires at least N debug
  // halts that find replay entries waiting.
  int tag_slot = -1;
  logic [Xlen-1:0] tag_base = '0;
  int unsigned waiting_expected = 0;

  // The bundle issued last before a vote is the tag in E1 in the last
  // cycle before the vote sequencer leaves its idle state (zero). In the
  // replay, which starts with the voted bundle's commit, a tag that stays
  // in E1 for two cycles or more is a held bundle, and at a halt at C it is
  // the youngest bundle that has reached E1 again. At most one younger
  // bundle can sit in R, so every other bundle up to the one issued last
  // before the vote has an entry that waits. The replay is over once the
  // voted bundle and every bundle up to that one have committed.
  typedef enum int {
    Idle,
    Voting,
    Replaying
  } phase_e;

  phase_e phase = Idle;
  int issued_top = 0;
  int commits_since = 0;
  int pulse_commits = 0;  // commits since the last fault_event_o pulse
  bit valid_before = 1'b0;  // a commit on the trace at the edge before
  int tag_now = 0;
  int run_now = 0;
  bit busy_before = 1'b0;  // vote sequencer state not zero
  int unsigned halts_waiting = 0;
  int unsigned halts_seen = 0;

  function automatic int tag_of(logic [Xlen-1:0] value);
    logic [Xlen-1:0] offset = value - tag_base;
    return (offset != '0 && offset < 256) ? int'(offset) : 0;
  endfunction

  function automatic logic [Xlen-1:0] alu_result(int slot);
    case (slot)
      0: return tb_top.u_dut.u_core.g_aslot[0].u_aslot.u_alu.result;
      1: return tb_top.u_dut.u_core.g_aslot[1].u_aslot.u_alu.result;
      2: return tb_top.u_dut.u_core.g_aslot[2].u_aslot.u_alu.result;
      default: return tb_top.u_dut.u_core.g_aslot[3].u_aslot.u_alu.result;
    endcase
  endfunction

  initial begin
    string spec;
    if ($value$plusargs("REPLAY_TAGS=%s", spec)) begin
      tag_slot = tb_pkg::next_field(spec).atoi();
      tag_base = Xlen'(tb_pkg::next_field(spec).atohex());
      if (tag_slot < 0 || tag_slot >= int'(NumAslots))
        $fatal(1, "replay: +REPLAY_TAGS names slot %0d", tag_slot);
    end
    void'($value$plusargs("REPLAY_WAITING=%d", waiting_expected));
  end

  // HALT
  // A halt is listed on the trace in the cycle after its decision at C, so
  // the tag of the decision cycle is the one sampled at the edge before.
  function automatic void halt_seen(logic [PcW-1:0] pc);
    int waiting = issued_top - tag_now - 1;
    halts_seen++;
    if (phase == Replaying && tag_now != 0 && run_now >= 2 && waiting > 0) begin
      halts_waiting++;
      $display("replay: halt before %h with bundle %0d in E1 for %0d cycles, %0d issued %s %0d", pc,
               tag_now, run_now, issued_top, "before the vote, waiting entries at least", waiting);
    end else if (phase == Voting || (phase == Replaying && pulse_commits == 1 && valid_before)) begin
      $display("replay: halt before %h at the boundary after a vote", pc);
    end else if (phase == Replaying) begin
      $display("replay: halt before %h in the replay, no entry seen waiting", pc);
    end
    phase = Idle;
  endfunction

  always @(posedge clk_i) begin
    if (tag_slot >= 0 && tb_top.rst_ni && tb_top.running) begin
      bit busy;
      int tag;
      busy = tb_top.u_dut.u_core.u_commit.u_vote.u_seq.u_state.q_o != '0;
      tag  = tag_of(alu_result(tag_slot));

      if (tb_top.u_dut.u_core.trace.debug) halt_seen(tb_top.u_dut.u_core.trace.pc);
      if (tb_top.u_dut.u_core.trace.valid && phase != Idle) begin
        commits_since++;
        pulse_commits++;
        if (commits_since >= issued_top + 1) phase = Idle;
      end

      if (busy && !busy_before) begin
        issued_top = tag_now;
        commits_since = 0;
        phase = Voting;
      end

      // The voted bundle commits in the cycle of its last fault_event_o
      // pulse, and E1 holds no bundle of the replay yet.
      if (tb_top.fault_event_o && phase != Idle) begin
        phase = Replaying;
        pulse_commits = 0;
        tag = 0;
      end

      run_now = (tag != 0 && tag == tag_now) ? run_now + 1 : 1;
      tag_now = tag;
      busy_before = busy;
      valid_before = tb_top.u_dut.u_core.trace.valid;
    end
  end

  always @(posedge tb_top.traffic_stop) begin
    if (tag_slot >= 0) begin
      $display("replay: %0d debug halts, %0d of them with replay entries waiting", halts_seen,
               halts_waiting);
      tb_pkg::check(halts_waiting >= waiting_expected, $sformatf(
                    "replay: %0d halts found replay entries waiting, expected at least %0d",
                    halts_waiting,
                    waiting_expected
                    ));
    end
  end

endmodule

bind tb_top tb_replay_watch u_replay_watch (.clk_i(clk_i));
