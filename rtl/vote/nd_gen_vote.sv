// Votes of the address generators, their third generations, buckets and replay retry.
module nd_gen_vote
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // buckets
    input logic core_rst_ni,  // episode and retry state

    // BUNDLE AT C
    input  logic                   valid_i,
    input  logic   [      PcW-1:0] pc_i,
    input  gen_c_t [NumLslots-1:0] gen_i,
    input  logic                   start_i,
    input  logic                   commit_i,
    input  logic                   leave_i,     // the bundle at C commits, traps or halts
    input  logic                   active_i,    // k is held and its thirds may run
    input  logic                   log_busy_i,  // an arithmetic vote writes the log
    input  logic                   rewind_k_i,
    input  logic   [         31:0] cycle_i,
    output logic                   idle_o,      // no generator vote after this cycle
    output logic                   fail_o,      // a vote of the episode had no majority
    output logic                   retry_o,     // k mismatched again after a retry

    // THIRD GENERATION
    output logic                 third_req_o,
    output logic [   LsIdxW-1:0] third_access_o,
    output logic [   LsIdxW-1:0] third_slot_o,
    output logic                 third_chk_o,
    input  logic [GenValueW-1:0] third_value_i,

    // VOTE
    output logic                       vote_o,
    output flog_record_t               record_o,
    output logic                       count_o,
    output logic         [GenIdxW-1:0] count_idx_o,

    // CONFIGURATION AND GROUND COMMANDS
    input  logic [  BucketW-1:0]              weight_i,
    input  logic [  BucketW-1:0]              threshold_i,
    input  logic [ClearRunW-1:0]              run_length_i,
    input  logic                              leak_i,
    input  logic [  NumGens-1:0]              ground_we_i,
    input  logic [  NumGens-1:0]              ground_bit_i,
    output logic [  NumGens-1:0]              marks_o,
    output logic [  NumGens-1:0]              perm_o,
    output logic [  NumGens-1:0][BucketW-1:0] level_o,
    output logic [  NumGens-1:0]              compare_o,
    output logic                              clear_o        // a compare clears a mark
);

  localparam logic [FlogSlotW-1:0] NoGenField = FlogSlotW'(NoGen);

  typedef struct packed {
    logic                      valid;
    logic [LsIdxW-1:0] access;
  } third_tag_t;

  typedef struct packed {
    logic [NumLslots-1:0]              requests;    // thirds not asked for yet
    logic [NumLslots-1:0]              votes;       // thirds back or not needed, not voted yet
    logic [NumLslots-1:0][GenIdxW-1:0] third;
    third_tag_t                        ask;         // request one cycle old
    third_tag_t                        answer;      // third_value_i belongs to this access
    logic                              armed;       // younger bundles are gone
    logic                              fail;
    logic [NumLslots-1:0]              transient;   // voted without a third
    logic                              retry;
    logic [NumLslots-1:0]              retry_mask;
    logic [PcW-1:0]                    retry_pc;
  } gen_state_t;

  gen_state_t q;
  gen_state_t d;

  // ACCESSES OF THE BUNDLE AT C
  logic [NumLslots-1:0] voted;
  logic [NumGens-1:0] members;

  always_comb begin
    members = '0;
    for (int l = 0; l < NumLslots; l++) begin
      voted[l] = gen_voted(gen_i[l]);
      if (voted[l]) begin
        members[gen_index(LsIdxW'(l), GenAgu)] = 1'b1;
        members[gen_index(chk_slot(LsIdxW'(l)), GenChk)] = 1'b1;
      end
    end
  end

  // THIRD GENERATOR
  // The AGU of the slot outside the pair comes first. Otherwise the lowest
  // healthy generator outside every voted pair of k serves.
  logic [NumGens-1:0] free_gens;
  logic [NumLslots-1:0][GenIdxW-1:0] third;

  assign free_gens = ~marks_o & ~members;

  always_comb begin
    for (int l = 0; l < NumLslots; l++) begin
      logic [GenIdxW-1:0] own;
      own = gen_index(chk_slot(chk_slot(LsIdxW'(l))), GenAgu);
      third[l] = NoGen;
      for (int g = NumGens - 1; g >= 0; g--) begin
        if (free_gens[g]) third[l] = GenIdxW'(g);
      end
      if (free_gens[own]) third[l] = own;
    end
  end

  // REQUESTS
  logic [LsIdxW-1:0] ask_access;
  logic ask;

  always_comb begin
    ask_access = '0;
    for (int l = NumLslots - 1; l >= 0; l--) begin
      if (q.requests[l]) ask_access = LsIdxW'(l);
    end
  end

  assign ask = active_i && q.armed && q.requests != '0;

  always_comb begin
    third_slot_o = '0;
    third_chk_o  = 1'b0;
    for (int l = 0; l < NumLslots; l++) begin
      if (ask_access == LsIdxW'(l)) begin
        third_slot_o = LsIdxW'(q.third[l] >> 1);
        third_chk_o  = q.third[l][0];
      end
    end
  end

  assign third_req_o    = ask;
  assign third_access_o = ask_access;

  // THIRD VALUES
  // Data only, so the capture registers are neither reset nor triplicated.
  logic [NumLslots-1:0][GenValueW-1:0] third_value_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLslots; l++) begin
      if (q.answer.valid && q.answer.access == LsIdxW'(l)) third_value_q[l] <= third_value_i;
    end
  end

  // VOTE
  logic [LsIdxW-1:0] access;
  logic [GenValueW-1:0] agu_value;
  logic [GenValueW-1:0] chk_value;
  logic [GenValueW-1:0] third_value;
  logic [GenIdxW-1:0] third_gen;
  logic has_third;
  logic third_eq_agu;
  logic third_eq_chk;
  logic majority;
  logic mark;
  logic [GenIdxW-1:0] mark_gen;
  logic [GenIdxW-1:0] agu_gen;
  logic [GenIdxW-1:0] chk_gen;
  logic [NumGens-1:0] charge;
  logic [NumGens-1:0] charge_permanent;
  vote_outcome_e outcome;

  // Accesses are voted in the order L0, L1, L2, so one without a third
  // waits for a lower one whose third is still on its way.
  logic [NumLslots-1:0] waiting;

  always_comb begin
    waiting = q.requests;
    if (q.ask.valid) waiting[q.ask.access] = 1'b1;
    if (q.answer.valid) waiting[q.answer.access] = 1'b1;
    access = '0;
    for (int l = NumLslots - 1; l >= 0; l--) begin
      if (q.votes[l] || waiting[l]) access = LsIdxW'(l);
    end
  end

  assign vote_o = q.votes[access] && !log_busy_i;

  always_comb begin
    agu_value   = '0;
    chk_value   = '0;
    third_value = '0;
    third_gen   = NoGen;
    for (int l = 0; l < NumLslots; l++) begin
      if (access == LsIdxW'(l)) begin
        agu_value   = gen_i[l].agu_value;
        chk_value   = gen_i[l].chk_value;
        third_value = third_value_q[l];
        third_gen   = q.third[l];
      end
    end
  end

  assign agu_gen      = gen_index(access, GenAgu);
  assign chk_gen      = gen_index(chk_slot(access), GenChk);
  assign has_third    = third_gen != NoGen;
  assign third_eq_agu = third_value == agu_value;
  assign third_eq_chk = third_value == chk_value;
  assign majority     = !has_third || third_eq_agu || third_eq_chk;
  assign mark         = has_third && third_eq_agu != third_eq_chk;
  assign mark_gen     = third_eq_agu ? chk_gen : agu_gen;

  always_comb begin
    charge = '0;
    charge[mark_gen] = vote_o && mark;
  end

  always_comb begin
    if (!majority) begin
      outcome = VoteMcheck;
    end else if (!mark) begin
      outcome = VoteTransient;
    end else if (charge_permanent[mark_gen]) begin
      outcome = VotePermanent;
    end else begin
      outcome = VoteMarked;
    end
  end

  always_comb begin
    record_o            = '0;
    record_o.cycle      = cycle_i;
    record_o.pc         = pc_i;
    record_o.gen        = 1'b1;
    record_o.marked     = mark ? mark_gen : NoGenField;
    record_o.opclass    = opclass_e'(0);
    record_o.outcome    = outcome;
    record_o.orig_slot  = agu_gen;
    record_o.dup_slot   = chk_gen;
    record_o.third_slot = third_gen;
    record_o.orig_value = AccW'(agu_value[AddrW-1:0]);
    record_o.dup_value  = AccW'(chk_value[AddrW-1:0]);
    record_o.orig_ptr   = agu_value[GenValueW-1:AddrW];
    record_o.dup_ptr    = chk_value[GenValueW-1:AddrW];
    if (has_third) begin
      record_o.third_value = AccW'(third_value[AddrW-1:0]);
      record_o.third_ptr   = third_value[GenValueW-1:AddrW];
    end
  end

  assign count_o     = vote_o && mark;
  assign count_idx_o = mark_gen;

  // EPISODE STATE
  logic [NumLslots-1:0] voted_now;

  always_comb begin
    voted_now = '0;
    voted_now[access] = vote_o;
  end

  always_comb begin
    d = q;
    d.ask = '{valid: ask, access : ask_access};
    d.answer = q.ask;
    if (start_i) begin
      d.third     = third;
      d.armed     = 1'b0;
      d.fail      = 1'b0;
      d.transient = '0;
      d.retry     = 1'b0;
      for (int l = 0; l < NumLslots; l++) begin
        d.requests[l] = voted[l] && third[l] != NoGen;
        d.votes[l]    = voted[l] && third[l] == NoGen;
      end
    end else begin
      if (active_i) d.armed = 1'b1;
      if (ask) d.requests[ask_access] = 1'b0;
      d.votes = q.votes & ~voted_now;
      if (q.answer.valid) d.votes[q.answer.access] = 1'b1;
      if (vote_o && !majority) d.fail = 1'b1;
      if (vote_o && !has_third) d.transient[access] = 1'b1;
      if (rewind_k_i) begin
        d.retry      = q.transient != '0;
        d.retry_mask = q.transient;
        d.retry_pc   = pc_i;
      end else if (leave_i) begin
        d.retry = 1'b0;
      end
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  nd_tmr_reg #(
      .Width     ($bits(gen_state_t)),
      .ResetValue('0)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (core_rst_ni),
      .we_i   (1'b1),
      .d_i    (d),
      .q_o    (q),
      .upset_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign idle_o = q.requests == '0 && !q.ask.valid && !q.answer.valid
      && (q.votes & ~voted_now) == '0;
  assign fail_o = q.fail;
  assign retry_o = q.retry && valid_i && pc_i == q.retry_pc && (voted & q.retry_mask) != '0;

  // BUCKETS
  // A marked generator counts once per committed bundle, and a disagreement wins.
  logic [NumGens-1:0] compare;
  logic [NumGens-1:0] compare_agree;
  logic [NumGens-1:0] clear;

  always_comb begin
    compare = '0;
    compare_agree = '1;
    for (int l = 0; l < NumLslots; l++) begin
      logic [GenIdxW-1:0] marked_gen;
      marked_gen = gen_i[l].agu_err ? gen_index(LsIdxW'(l), GenAgu) :
          gen_index(chk_slot(LsIdxW'(l)), GenChk);
      if (commit_i && gen_single_marked(gen_i[l])) begin
        compare[marked_gen] = 1'b1;
        if (gen_i[l].diff) compare_agree[marked_gen] = 1'b0;
      end
    end
  end

  for (genvar g = 0; g < NumGens; g++) begin : g_gen
    nd_bucket u_bucket (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .weight_i          (weight_i),
        .threshold_i       (threshold_i),
        .run_length_i      (run_length_i),
        .leak_i            (leak_i),
        .charge_i          (charge[g]),
        .charge_permanent_o(charge_permanent[g]),
        .ground_we_i       (ground_we_i[g]),
        .ground_bit_i      (ground_bit_i[g]),
        .compare_i         (compare[g]),
        .agree_i           (compare_agree[g]),
        .clear_o           (clear[g]),
        .mark_o            (marks_o[g]),
        .perm_o            (perm_o[g]),
        .level_o           (level_o[g])
    );
  end

  assign compare_o = compare;
  assign clear_o   = clear != '0;

endmodule
