// Bundle-level model of the pair, schedule and trap rules.
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// The model class lives in its package, and the testbench reads its results
// through the handle, which lint does not follow.
package tb_commit_model_pkg;
  import nd_pkg::*;

  // TVAL tags and other numbers come from the pair and trap notes, not from the RTL.
  localparam logic [31:0] TvalAcc = 32'h100;
  localparam logic [31:0] TvalEntry = 32'h200;

  typedef struct {
    bit               live;
    int               depth;
    int               slot;
    int               opclass;
    bit               fault;
    logic [AccW-1:0]  value;
    logic [FlagW-1:0] flags;
    int               dst;      // kept for the stimulus, not checked by the rules
    bit               dst_acc;
  } entry_t;

  typedef struct {
    bit set;
    int depth;
    int entry;
  } mark_t;

  class pair_model;
    entry_t trf[TrfEntries];
    mark_t regs[NumRegs];
    mark_t accs[NumAcc];
    int depth;

    // Bundle at C, as last given to predict
    aop_t [NumAslots-1:0] aop;
    logic [NumAslots-1:0][AccW-1:0] res;
    logic [NumAslots-1:0][FlagW-1:0] flg;
    lop_t [NumLslots-1:0] lop;
    bop_t bop;

    // Prediction
    bit commit;
    bit trap;
    bit vote;
    cause_e cause;
    mcause_e mcause;
    logic [31:0] tval;
    bit [NumAslots-1:0] wb_en;
    logic [NumAslots-1:0][AccW-1:0] wb_val;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (trf[e]) trf[e] = '{default: 0};
      foreach (regs[r]) regs[r] = '{default: 0};
      foreach (accs[a]) accs[a] = '{default: 0};
      depth = 0;
    endfunction

    // CLASSIFICATION
    function bit split_orig(int s);
      return aop[s].valid && !aop[s].mod && !aop[s].same_bundle;
    endfunction

    function bit split_dup(int s);
      return aop[s].valid && aop[s].mod && !aop[s].same_bundle;
    endfunction

    function int reg_of(logic [RegFieldW-1:0] field);
      return int'(field) % NumRegs;
    endfunction

    // A register or accumulator that blocks an access of slot s (-1 for L and B).
    function bit reg_hot(int r, int s);
      if (!regs[r].set || regs[r].depth != depth) return 0;
      if (s >= 0 && split_dup(s) && regs[r].entry == int'(aop[s].refreg)) return 0;
      return 1;
    endfunction

    function bit acc_hot(int a, int s);
      if (!accs[a].set || accs[a].depth != depth) return 0;
      if (s >= 0 && split_dup(s) && accs[a].entry == int'(aop[s].refreg)) return 0;
      return 1;
    endfunction

    function bit reg_closed(int r);
      for (int t = 0; t < NumAslots; t++) begin
        bit closes = split_dup(t) && aop[t].wr_reg;
        if (closes && reg_of(aop[t].dst) == r && regs[r].entry == int'(aop[t].refreg)) return 1;
      end
      return 0;
    endfunction

    function bit acc_closed(int a);
      for (int t = 0; t < NumAslots; t++) begin
        bit closes = split_dup(t) && aop[t].wr_acc;
        if (closes && int'(aop[t].dst[AccIdxW-1:0]) == a && accs[a].entry == int'(aop[t].refreg))
          return 1;
      end
      return 0;
    endfunction

    function bit entry_freed(int e);
      for (int t = 0; t < NumAslots; t++) begin
        if (split_dup(t) && int'(aop[t].refreg) == e) return 1;
      end
      return 0;
    endfunction

    // RULE 4
    function bit reffu_bad(int s);
      int fu = int'(aop[s].reffu);
      return fu == s || fu >= NumAslots || (aop[s].opclass == OpcFma && fu == 3);
    endfunction

    // RULE 3
    function bit dup_entry_bad(int s);
      int e = int'(aop[s].refreg);
      if (!trf[e].live || trf[e].depth != depth || trf[e].slot != int'(aop[s].reffu) ||
          trf[e].opclass != int'(aop[s].opclass))
        return 1;
      for (int t = 0; t < s; t++) begin
        if (split_dup(t) && aop[t].refreg == aop[s].refreg) return 1;
      end
      return 0;
    endfunction

    // RULE 2
    function bit orig_entry_bad(int s);
      int e = int'(aop[s].refreg);
      int dst = reg_of(aop[s].dst);
      int acc = int'(aop[s].dst[AccIdxW-1:0]);
      if (trf[e].live && !entry_freed(e)) return 1;
      if (aop[s].wr_reg && regs[dst].set && !reg_closed(dst)) return 1;
      if (aop[s].wr_acc && accs[acc].set && !acc_closed(acc)) return 1;
      for (int t = 0; t < s; t++) begin
        if (split_orig(t) && aop[t].refreg == aop[s].refreg) return 1;
      end
      return 0;
    endfunction

    // First schedule violation of an arithmetic slot, or -1.
    function int a_violation(int s);
      aop_t op = aop[s];
      int   dst = reg_of(op.dst);
      int   acc = int'(op.dst[AccIdxW-1:0]);
      if (!op.valid) return -1;
      if (op.rd_src1 && reg_hot(reg_of(op.src1), s)) return reg_of(op.src1);
      if (op.rd_src2 && reg_hot(reg_of(op.src2), s)) return reg_of(op.src2);
      if (op.rd_src3 && reg_hot(reg_of(op.src3), s)) return reg_of(op.src3);
      if (op.rd_acc && acc_hot(int'(op.acc_src), s)) return TvalAcc + int'(op.acc_src);
      if (!split_orig(s) && op.wr_reg && reg_hot(dst, s)) return dst;
      if (!split_orig(s) && op.wr_acc && acc_hot(acc, s)) return TvalAcc + acc;
      if (reffu_bad(s)) return TvalEntry + int'(op.refreg);
      if (split_orig(s) && orig_entry_bad(s)) return TvalEntry + int'(op.refreg);
      if (split_dup(s) && dup_entry_bad(s)) return TvalEntry + int'(op.refreg);
      return -1;
    endfunction

    function int l_violation(int l);
      int first = reg_of(lop[l].reg_idx);
      if (!lop[l].valid) return -1;
      if ((lop[l].rd_reg || lop[l].wr_reg) && reg_hot(first, -1)) return first;
      if ((lop[l].rd_pair || lop[l].wr_pair) && reg_hot(first | 1, -1)) return first | 1;
      return -1;
    endfunction

    function int b_violation();
      if (!bop.valid) return -1;
      if (bop.rd_reg && reg_hot(reg_of(bop.rs), -1)) return reg_of(bop.rs);
      if (bop.wr_reg && reg_hot(reg_of(bop.rd), -1)) return reg_of(bop.rd);
      if (bop.opcode == OpRte) begin
        for (int e = 0; e < TrfEntries; e++) begin
          bit opened = 0;
          for (int s = 0; s < NumAslots; s++) begin
            if (split_orig(s) && int'(aop[s].refreg) == e) opened = 1;
          end
          if ((trf[e].live && trf[e].depth == depth && !entry_freed(e)) || opened)
            return TvalEntry + e;
        end
      end
      return -1;
    endfunction

    // COMPARE
    function bit pair_ok(int s);
      return !reffu_bad(s) && (aop[s].same_bundle || !dup_entry_bad(s));
    endfunction

    function void compare(int s, output bit mismatch, output bit both);
      bit own = aop[s].err_opc;
      bit other;
      logic [AccW-1:0] value;
      logic [FlagW-1:0] flags;
      mismatch = 0;
      both = 0;
      if (!aop[s].valid || !aop[s].mod || !pair_ok(s)) return;
      if (aop[s].same_bundle) begin
        other = aop[int'(aop[s].reffu)].err_opc;
        value = res[int'(aop[s].reffu)];
        flags = flg[int'(aop[s].reffu)];
      end else begin
        other = trf[int'(aop[s].refreg)].fault;
        value = trf[int'(aop[s].refreg)].value;
        flags = trf[int'(aop[s].refreg)].flags;
      end
      both = own && other;
      mismatch = !own && !other && (value !== res[s] || flags !== flg[s]);
    endfunction

    // PREDICTION
    function void predict(
        input logic valid, input logic hold, input exc_t exc, input aop_t [NumAslots-1:0] aop_in,
        input logic [NumAslots-1:0][AccW-1:0] res_in, input logic [NumAslots-1:0][FlagW-1:0] flg_in,
        input lop_t [NumLslots-1:0] lop_in, input bop_t bop_in);
      bit found;
      aop = aop_in;
      res = res_in;
      flg = flg_in;
      lop = lop_in;
      bop = bop_in;
      cause = CauseNone;
      mcause = McNone;
      tval = 0;
      found = 0;

      if (exc.valid && exc.cause == CauseMcheck) begin
        cause  = CauseMcheck;
        mcause = exc.mcause;
        found  = 1;
      end
      // A mismatch with neither member marked is voted when nothing else
      // traps, and the testbench's third execution agrees with the duplicate.
      vote = 0;
      for (int s = 0; s < NumAslots; s++) begin
        bit mismatch;
        bit both;
        compare(s, mismatch, both);
        if (mismatch) vote = 1;
        if (both && !found) begin
          cause  = CauseMcheck;
          mcause = McBothMarked;
          found  = 1;
        end
      end
      if (!found && exc.valid && (exc.cause == CauseFetchAccess || exc.cause == CauseIllegal)) begin
        cause = exc.cause;
        tval  = int'(exc.tval);
        found = 1;
      end
      for (int s = 0; s < NumAslots && !found; s++) begin
        int v = a_violation(s);
        if (v >= 0) begin
          cause = CauseSchedule;
          tval  = v;
          found = 1;
        end
      end
      for (int l = 0; l < NumLslots && !found; l++) begin
        int v = l_violation(l);
        if (v >= 0) begin
          cause = CauseSchedule;
          tval  = v;
          found = 1;
        end
      end
      if (!found && b_violation() >= 0) begin
        cause = CauseSchedule;
        tval  = b_violation();
        found = 1;
      end
      if (!found && bop.valid && bop.opcode == OpTrap) begin
        cause = CauseTrap;
        tval  = int'(bop.offset[15:0]);
        found = 1;
      end
      if (found && depth == MaxDepth) begin
        cause  = CauseMcheck;
        mcause = McDepth;
      end
      if (cause == CauseMcheck) tval = int'(mcause);

      vote   = valid && vote && !found;
      trap   = valid && found;
      commit = valid && !found && !hold;

      for (int s = 0; s < NumAslots; s++) begin
        bit writes = aop[s].valid && (aop[s].wr_reg || aop[s].wr_acc);
        wb_val[s] = res[s];
        wb_en[s]  = 0;
        if (aop[s].valid && aop[s].same_bundle) begin
          if (aop[s].mod) wb_en[s] = !aop[s].err_opc;
          else wb_en[s] = aop[int'(aop[s].reffu)].err_opc;
        end else if (split_dup(s)) begin
          wb_en[s] = 1;
          if (aop[s].err_opc) wb_val[s] = trf[int'(aop[s].refreg)].value;
        end
        wb_en[s] = wb_en[s] && writes && commit;
      end
    endfunction

    // STATE UPDATE
    function void update();
      if (trap) begin
        if (depth < MaxDepth) depth++;
        return;
      end
      if (!commit) return;
      if (bop.valid && bop.opcode == OpTrfdrop) begin
        int dropped = int'(bop.offset[DepthW-1:0]);
        foreach (trf[e]) if (trf[e].depth == dropped) trf[e].live = 0;
        foreach (regs[r]) if (regs[r].depth == dropped) regs[r].set = 0;
        foreach (accs[a]) if (accs[a].depth == dropped) accs[a].set = 0;
      end
      for (int s = 0; s < NumAslots; s++) begin
        if (split_dup(s)) begin
          int e = int'(aop[s].refreg);
          trf[e].live = 0;
          if (aop[s].wr_reg && regs[reg_of(aop[s].dst)].entry == e)
            regs[reg_of(aop[s].dst)].set = 0;
          if (aop[s].wr_acc && accs[int'(aop[s].dst[AccIdxW-1:0])].entry == e)
            accs[int'(aop[s].dst[AccIdxW-1:0])].set = 0;
        end
      end
      for (int s = 0; s < NumAslots; s++) begin
        if (split_orig(s)) begin
          int e = int'(aop[s].refreg);
          trf[e] = '{
              live: 1,
              depth: depth,
              slot: s,
              opclass: int'(aop[s].opclass),
              fault: aop[s].err_opc,
              value: res[s],
              flags: flg[s],
              dst: aop[s].wr_acc ? int'(aop[s].dst[AccIdxW-1:0]) : reg_of(aop[s].dst),
              dst_acc: aop[s].wr_acc
          };
          if (aop[s].wr_reg && reg_of(aop[s].dst) != 0)
            regs[reg_of(aop[s].dst)] = '{set: 1, depth: depth, entry: e};
          if (aop[s].wr_acc)
            accs[int'(aop[s].dst[AccIdxW-1:0])] = '{set: 1, depth: depth, entry: e};
        end
      end
      if (bop.valid && bop.opcode == OpRte && depth > 0) depth--;
    endfunction

    function logic [TrfEntries-1:0] live_vector();
      logic [TrfEntries-1:0] live;
      foreach (trf[e]) live[e] = trf[e].live;
      return live;
    endfunction

    function logic [NumRegs-1:0] reg_vector();
      logic [NumRegs-1:0] set;
      foreach (regs[r]) set[r] = regs[r].set;
      return set;
    endfunction

  endclass

endpackage
