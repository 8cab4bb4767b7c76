// Cover points of generator votes, bound into nd_vote.
module tb_cover_gen
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         start_i,  // a vote episode starts with k at C
    input logic         [NumAslots-1:0] pairs_i,  // mismatching arithmetic duplicates
    input gen_c_t       [NumLslots-1:0] gen_i,
    input logic                         vote_i,   // a generator record is written
    input flog_record_t                 record_i
);

  logic [NumLslots-1:0] gen_mismatch;
  logic [NumLslots-1:0][FlogSlotW-1:0] agu_gen;
  logic [NumLslots-1:0][FlogSlotW-1:0] chk_gen;
  logic [NumLslots-1:0] voted;
  logic [NumLslots-1:0] third_agu;
  logic [NumLslots-1:0] third_chk;
  logic [NumLslots-1:0] no_majority;
  logic [NumLslots-1:0] no_third;

  // outcome of each access
  always_comb begin
    for (int l = 0; l < NumLslots; l++) begin
      gen_mismatch[l] = gen_voted(gen_i[l]);
      agu_gen[l] = FlogSlotW'(gen_index(LsIdxW'(l), 0));
      chk_gen[l] = FlogSlotW'(gen_index(chk_slot(LsIdxW'(l)), 1));
      voted[l] = vote_i && record_i.gen && record_i.orig_slot == agu_gen[l]
          && record_i.dup_slot == chk_gen[l];
      third_agu[l] = voted[l] && record_i.outcome inside {VoteMarked, VotePermanent}
          && record_i.marked == record_i.dup_slot;
      third_chk[l] = voted[l] && record_i.outcome inside {VoteMarked, VotePermanent}
          && record_i.marked == record_i.orig_slot;
      no_majority[l] = voted[l] && record_i.outcome == VoteMcheck && record_i.third_slot != NoSlot;
      no_third[l] = voted[l] && record_i.outcome == VoteTransient && record_i.third_slot == NoSlot;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ACCESS L0
  c_gen_l0_third_agu :
  cover property (third_agu[0]);

  c_gen_l0_third_chk :
  cover property (third_chk[0]);

  c_gen_l0_no_majority :
  cover property (no_majority[0]);

  c_gen_l0_no_third :
  cover property (no_third[0]);

  // ACCESS L1
  c_gen_l1_third_agu :
  cover property (third_agu[1]);

  c_gen_l1_third_chk :
  cover property (third_chk[1]);

  c_gen_l1_no_majority :
  cover property (no_majority[1]);

  c_gen_l1_no_third :
  cover property (no_third[1]);

  // ACCESS L2
  c_gen_l2_third_agu :
  cover property (third_agu[2]);

  c_gen_l2_third_chk :
  cover property (third_chk[2]);

  c_gen_l2_no_majority :
  cover property (no_majority[2]);

  c_gen_l2_no_third :
  cover property (no_third[2]);

  // MISMATCHES IN ONE BUNDLE
  // sampled through arguments, which are read at the edge
  covergroup cg_gen_accesses with function sample (logic [NumLslots-1:0] mismatch);
    cp_accesses: coverpoint $countones(mismatch) {bins one = {1}; bins two = {2}; bins three = {3};}
  endgroup

  cg_gen_accesses gen_accesses = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && start_i) gen_accesses.sample(gen_mismatch);
  end

  c_gen_beside_arith :
  cover property (start_i && gen_mismatch != '0 && pairs_i != '0);

endmodule
