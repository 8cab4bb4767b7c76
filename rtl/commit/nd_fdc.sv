// Pair compare and write-back choice of one arithmetic slot at C.
module nd_fdc
  import nd_pkg::*;
  import nd_commit_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    // verilator lint_off UNUSEDSIGNAL
    // Only the pair fields of the decoded syllable are used here.
    input  aop_t                   aop_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [ AccW-1:0] result_i,
    input  logic       [FlagW-1:0] flags_i,
    input  logic                   partner_marked_i,
    input  logic       [ AccW-1:0] partner_result_i,
    input  logic       [FlagW-1:0] partner_flags_i,
    // verilator lint_off UNUSEDSIGNAL
    // The entry tags are checked in nd_trf.
    input  trf_entry_t             entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   entry_bad_i,
    input  logic                   fix_i,             // a vote decided the value
    input  logic       [ AccW-1:0] fix_value_i,
    input  logic       [FlagW-1:0] fix_flags_i,
    output logic                   split_orig_o,
    output logic                   split_dup_o,
    output logic                   reffu_bad_o,
    output logic                   mismatch_o,
    output logic                   both_marked_o,
    output logic                   single_marked_o,   // exactly one member is marked
    output logic                   agree_o,
    output logic       [FuIdW-1:0] marked_slot_o,
    output logic       [ AccW-1:0] ref_value_o,       // the original's value
    output logic       [FlagW-1:0] ref_flags_o,
    output logic                   wb_en_o,
    output logic       [ AccW-1:0] wb_val_o,
    output logic       [FlagW-1:0] wb_flags_o
);

  logic             original;
  logic             duplicate;
  logic             same_bundle;
  logic             own_marked;
  logic             ref_marked;
  logic [ AccW-1:0] ref_value;
  logic [FlagW-1:0] ref_flags;
  logic             agree;
  logic [ AccW-1:0] own_value;
  logic [FlagW-1:0] own_flags;
  logic             pair_ok;
  logic             writes;

  // CLASSIFICATION
  assign original = aop_i.valid && !aop_i.mod;
  assign duplicate = aop_i.valid && aop_i.mod;
  assign same_bundle = aop_i.same_bundle;
  assign split_orig_o = original && !same_bundle;
  assign split_dup_o = duplicate && !same_bundle;
  assign own_marked = aop_i.err_opc;
  assign writes = aop_i.wr_reg || aop_i.wr_acc;

  // REFFU CHECK
  assign reffu_bad_o = aop_i.valid &&
      ((32'(aop_i.reffu) == Slot) || (32'(aop_i.reffu) >= NumAslots) ||
       (aop_i.opclass == OpcFma && 32'(aop_i.reffu) == 32'(SlotA3)));

  // COMPARE
  // A voted duplicate carries the majority, and its compare is settled.
  assign own_value = fix_i ? fix_value_i : result_i;
  assign own_flags = fix_i ? fix_flags_i : flags_i;
  assign ref_value = same_bundle ? partner_result_i : entry_i.value;
  assign ref_flags = same_bundle ? partner_flags_i : entry_i.flags;
  assign ref_marked = same_bundle ? partner_marked_i : entry_i.fault;
  assign agree = (result_i == ref_value) && (flags_i == ref_flags);
  assign pair_ok = !reffu_bad_o && (same_bundle || !entry_bad_i);

  assign mismatch_o = duplicate && pair_ok && !own_marked && !ref_marked && !agree && !fix_i;
  assign both_marked_o = duplicate && pair_ok && own_marked && ref_marked;
  assign single_marked_o = duplicate && pair_ok && (own_marked != ref_marked);
  assign agree_o = agree;
  assign marked_slot_o = own_marked ? FuIdW'(Slot) : aop_i.reffu;
  assign ref_value_o = ref_value;
  assign ref_flags_o = ref_flags;

  // WRITE-BACK CHOICE
  always_comb begin
    wb_en_o    = 1'b0;
    wb_val_o   = own_value;
    wb_flags_o = own_flags;
    if (duplicate && same_bundle) begin
      wb_en_o = !own_marked;
    end else if (duplicate) begin
      wb_en_o = 1'b1;
      if (own_marked) begin
        wb_val_o   = entry_i.value;
        wb_flags_o = entry_i.flags;
      end
    end else if (original && same_bundle) begin
      wb_en_o = partner_marked_i;
    end
    wb_en_o = wb_en_o && writes;
  end

endmodule
