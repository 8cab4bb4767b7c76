// Types shared by the modules of the voting unit.
package nd_vote_pkg;
  import nd_pkg::*;

  localparam int unsigned NoSlot = 7;  // slot field of a record that names no slot
  localparam int unsigned FlogSlotW = 3;
  localparam int unsigned FlogCountW = 8;

  // SEQUENCER
  typedef enum logic [2:0] {
    VsIdle     = 3'd0,
    VsIssue    = 3'd1,  // third executions leave, one pair a cycle
    VsWait     = 3'd2,  // every pair issued, the last ones not voted yet
    VsCommit   = 3'd3,  // every pair voted, k commits or takes the machine check
    VsBoundary = 3'd4,  // k committed, the kept trap request is taken
    VsReplay   = 3'd5   // discarded bundles issue again from the replay buffer
  } vote_state_e;

  // an operation on its way from the vote issue register to the vote
  typedef struct packed {
    logic             valid;
    logic [FuIdW-1:0] pair;   // duplicate's slot
  } vote_tag_t;

  // FAULT-LOG RECORD
  typedef struct packed {
    logic [31:0]          cycle;
    logic [PcW-1:0]       pc;
    logic [FlogSlotW-1:0] marked;
    opclass_e             opclass;
    vote_outcome_e        outcome;
    logic [FlogSlotW-1:0] orig_slot;
    logic [FlogSlotW-1:0] dup_slot;
    logic [FlogSlotW-1:0] third_slot;
    logic [AccW-1:0]      orig_value;
    logic [AccW-1:0]      dup_value;
    logic [AccW-1:0]      third_value;
    logic [FlagW-1:0]     orig_flags;
    logic [FlagW-1:0]     dup_flags;
    logic [FlagW-1:0]     third_flags;
    logic                 gen;          // generator vote, the slot fields name generators
    logic [AddrW-1:0]     orig_ptr;     // pointer values of a generator vote
    logic [AddrW-1:0]     dup_ptr;
    logic [AddrW-1:0]     third_ptr;
  } flog_record_t;

  // GENERATOR PAIRS
  // verilator lint_off UNUSEDSIGNAL
  // The compare flags are read from the whole record of an access.
  function automatic logic [GenIdxW-1:0] gen_index(logic [LsIdxW-1:0] slot, int unsigned kind);
    return GenIdxW'(NumGenKinds * 32'(slot) + kind);
  endfunction

  // a mismatch of an access with neither generator marked is voted
  function automatic logic gen_voted(gen_c_t access);
    return access.valid && access.diff && !access.agu_err && !access.chk_err;
  endfunction

  function automatic logic gen_single_marked(gen_c_t access);
    return access.valid && (access.agu_err != access.chk_err);
  endfunction

  function automatic logic gen_both_marked(gen_c_t access);
    return access.valid && access.agu_err && access.chk_err;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
