// D stage, routing and decoding the syllables of a bundle.
module nd_issue
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input  logic                                 valid_i,
    input  logic       [      PcW-1:0]           pc_i,
    input  logic       [   MaxSyl-1:0][SylW-1:0] syl_i,
    input  logic       [    NsylW-1:0]           nsyl_i,
    input  logic       [      PcW-1:0]           seq_npc_i,
    input  logic       [      PcW-1:0]           pred_npc_i,
    input  loop_snap_t                           loop_cnt_i,
    input  logic                                 ecc_err_i,
    input  logic                                 fetch_fault_i,
    input  fault_vec_t [NumAslots-1:0]           fault_vec_i,
    input  logic                                 supervisor_i,
    input  logic       [  FrmCsrW-1:0]           frm_i,
    input  logic       [ NumBreak-1:0]           break_en_i,
    input  logic       [ NumBreak-1:0][ PcW-1:0] break_pc_i,
    output bundle_t                              bundle_o
);

  // ROUTING
  logic [NumSlotIds-1:0][MaxSyl-1:0] hit;
  logic [NumSlotIds-1:0][  SylW-1:0] routed;
  // verilator lint_off UNUSEDSIGNAL
  logic [NumSlotIds-1:0]             present;  // absent slots of the proof build are unread
  // verilator lint_on UNUSEDSIGNAL
  logic [NumSlotIds-1:0]             doubled;
  logic                              slot_missing;  // slot 7 or an arithmetic slot the build lacks

  always_comb begin
    hit = '0;
    routed = '0;
    doubled = '0;
    slot_missing = 1'b0;
    for (int unsigned i = 0; i < MaxSyl; i++) begin
      logic [SlotIdW-1:0] slot;
      slot = syl_slot(syl_i[i]);
      if (i < 32'(nsyl_i)) begin
        if (32'(slot) >= NumSlotIds || (32'(slot) >= NumAslots && slot < SlotL0)) begin
          slot_missing = 1'b1;
        end
        for (int unsigned k = 0; k < NumSlotIds; k++) begin
          if (32'(slot) == k) begin
            doubled[k] |= (hit[k] != '0);
            hit[k][i] = 1'b1;
            routed[k] |= syl_i[i];
          end
        end
      end
    end
    for (int unsigned k = 0; k < NumSlotIds; k++) begin
      present[k] = (hit[k] != '0);
    end
  end

  // DECODERS
  aop_t [ NumAslots-1:0] aop_raw;
  lop_t [ NumLslots-1:0] lop;
  bop_t                  bop;
  logic [NumSlotIds-1:0] illegal;

  for (genvar s = 0; s < NumSlotIds; s++) begin : g_dec
    if (s < NumAslots) begin : g_arith
      lop_t unused_lop;
      bop_t unused_bop;
      nd_decode #(
          .Kind(KindArith)
      ) u_decode (
          .present_i(present[s]),
          .syl_i    (routed[s]),
          .aop_o    (aop_raw[s]),
          .lop_o    (unused_lop),
          .bop_o    (unused_bop),
          .illegal_o(illegal[s])
      );
    end else if ((s >= SlotL0 && s < SlotB) || s == SlotL2) begin : g_ls
      localparam int unsigned LsIdx = (s == SlotL2) ? 2 : s - 32'(SlotL0);
      aop_t unused_aop;
      bop_t unused_bop;
      nd_decode #(
          .Kind(KindLs)
      ) u_decode (
          .present_i(present[s]),
          .syl_i    (routed[s]),
          .aop_o    (unused_aop),
          .lop_o    (lop[LsIdx]),
          .bop_o    (unused_bop),
          .illegal_o(illegal[s])
      );
    end else if (s == SlotB) begin : g_branch
      aop_t unused_aop;
      lop_t unused_lop;
      nd_decode #(
          .Kind(KindBranch)
      ) u_decode (
          .present_i(present[s]),
          .syl_i    (routed[s]),
          .aop_o    (unused_aop),
          .lop_o    (unused_lop),
          .bop_o    (bop),
          .illegal_o(illegal[s])
      );
    end else begin : g_absent
      assign illegal[s] = 1'b0;
    end
  end

  // POINTER UPDATE CONFLICT
  // L0 and L1 writing the same pointer-file register in one bundle is illegal.
  logic [NumLslots-1:0]              ptr_wr;
  logic [NumLslots-1:0][        1:0] ptr_kind;
  logic [NumLslots-1:0][PtrIdxW-1:0] ptr_idx;
  logic                              ptr_clash;

  always_comb begin
    for (int unsigned l = 0; l < NumLslots; l++) begin
      ptr_wr[l]   = 1'b0;
      ptr_kind[l] = PkPtr;
      ptr_idx[l]  = lop[l].ptr;
      if (lop[l].opcode inside {OpLd, OpSt}) begin
        ptr_wr[l] = lop[l].amode inside {AmPostImm, AmPostMod};
      end else if (lop[l].opcode inside {OpPset, OpPseti}) begin
        ptr_wr[l]   = 1'b1;
        ptr_kind[l] = lop[l].kind;
        ptr_idx[l]  = lop[l].kind_idx;
      end
    end
  end

  assign ptr_clash = ptr_wr[0] && ptr_wr[1] && ptr_kind[0] == ptr_kind[1]
      && ptr_idx[0] == ptr_idx[1];

  // CSR ACCESS AND PRIVILEGE
  // The mode seen here is current because every mode change restarts fetch,
  // so these cases trap with the syllable in TVAL instead of zero at C.
  logic csr_defined;
  logic csr_read_only;
  logic csr_user_ok;
  logic priv_illegal;

  always_comb begin
    csr_defined   = nd_commit_pkg::csr_defined(bop.csr);
    csr_read_only = nd_commit_pkg::csr_read_only(bop.csr);
    csr_user_ok   = bop.csr inside {CsrFlags, CsrFrm, CsrCycle, CsrCycleh, CsrRetired};
  end

  always_comb begin
    priv_illegal = 1'b0;
    if (bop.valid) begin
      unique case (bop.opcode)
        OpCsrr: priv_illegal = !csr_defined || (!supervisor_i && !csr_user_ok);
        OpCsrw: priv_illegal = !csr_defined || csr_read_only || (!supervisor_i && !csr_user_ok);
        OpRte, OpTrfdrop: priv_illegal = !supervisor_i;
        default: ;
      endcase
    end
  end

  // FMA SLOTS AND DYNAMIC ROUNDING
  // Every write of FRM restarts fetch, so the mode read here is current.
  logic fma_missing;

  always_comb begin
    fma_missing = 1'b0;
    for (int unsigned s = NumFmaSlots; s < NumAslots; s++) begin
      if (aop_raw[s].valid && aop_raw[s].opclass == OpcFma) fma_missing = 1'b1;
    end
  end

  // PAIRS AND ERROPC
  aop_t [NumAslots-1:0] aop;

  always_comb begin
    aop = aop_raw;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      aop[s].err_opc = aop_raw[s].valid && fault_vec_i[s][aop_raw[s].opclass];
      if (aop_raw[s].opclass == OpcFma && aop_raw[s].ctl[CtlFrmLsb+:FrmW] == FrmDyn) begin
        aop[s].ctl[CtlFrmLsb+:FrmW] = {1'b0, frm_i};
      end
    end
    for (int unsigned s = 0; s < NumAslots; s++) begin
      for (int unsigned p = 0; p < NumAslots; p++) begin
        if (p != s && 32'(aop[s].reffu) == p && aop[p].valid && aop[s].valid
            && aop[p].mod != aop[s].mod && 32'(aop[p].reffu) == s
            && aop[p].opcode == aop[s].opcode && aop[p].refreg == aop[s].refreg) begin
          aop[s].same_bundle = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < NumAslots; s++) begin
      logic partner_marked;
      partner_marked = 1'b0;
      for (int unsigned p = 0; p < NumAslots; p++) begin
        if (32'(aop[s].reffu) == p) begin
          partner_marked = aop[p].err_opc;
        end
      end
      if (!aop[s].mod) begin
        aop[s].wb_owner = aop[s].same_bundle && partner_marked && !aop[s].err_opc;
      end else begin
        aop[s].wb_owner = !(aop[s].same_bundle && aop[s].err_opc && !partner_marked);
      end
    end
  end

  // TWO WRITERS OF ONE REGISTER
  // Only the member of a same-bundle pair that owns the write counts, and a
  // split original writes the TRF only. Two writes to r0 are harmless.
  localparam int unsigned NumRegWriters = NumAslots + 2 * NumLslots + 1;

  logic [NumRegWriters-1:0]                reg_writes;
  logic [NumRegWriters-1:0][RegFieldW-1:0] reg_written;
  logic [    NumAslots-1:0]                acc_writes;
  logic                                    write_clash;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      reg_writes[s]  = aop[s].wb_owner && aop[s].wr_reg && aop[s].dst != '0;
      reg_written[s] = aop[s].dst;
      acc_writes[s]  = aop[s].wb_owner && aop[s].wr_acc;
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      reg_writes[NumAslots+2*l] = lop[l].wr_reg && lop[l].reg_idx != '0;
      reg_written[NumAslots+2*l] = lop[l].reg_idx;
      reg_writes[NumAslots+2*l+1] = lop[l].wr_pair;
      reg_written[NumAslots+2*l+1] = reg_next(lop[l].reg_idx);
    end
    reg_writes[NumRegWriters-1] = bop.wr_reg && bop.rd != '0;
    reg_written[NumRegWriters-1] = bop.rd;

    write_clash = 1'b0;
    for (int unsigned i = 0; i < NumRegWriters; i++) begin
      for (int unsigned j = i + 1; j < NumRegWriters; j++) begin
        if (reg_writes[i] && reg_writes[j] && reg_written[i] == reg_written[j]) begin
          write_clash = 1'b1;
        end
      end
    end
    for (int unsigned i = 0; i < NumAslots; i++) begin
      for (int unsigned j = i + 1; j < NumAslots; j++) begin
        if (acc_writes[i] && acc_writes[j] && acc_idx(aop[i].dst) == acc_idx(aop[j].dst)) begin
          write_clash = 1'b1;
        end
      end
    end
  end

  // EXCEPTIONS FOUND IN D
  logic unstopped;  // the last syllable fetch delivered has no stop bit
  logic any_illegal;
  exc_t exc;

  always_comb begin
    unstopped = 1'b1;
    for (int unsigned i = 0; i < MaxSyl; i++) begin
      if (32'(nsyl_i) == i + 1) begin
        unstopped = !syl_stop(syl_i[i]);
      end
    end
  end

  assign any_illegal = unstopped || slot_missing || (doubled != '0) || (illegal != '0)
      || ptr_clash || write_clash || priv_illegal || fma_missing;

  always_comb begin
    exc = '0;
    if (ecc_err_i) begin
      exc.valid  = 1'b1;
      exc.cause  = CauseMcheck;
      exc.mcause = McFetchEcc;
      exc.tval   = AddrW'(McFetchEcc);
    end else if (fetch_fault_i) begin
      exc.valid = 1'b1;
      exc.cause = CauseFetchAccess;
      exc.tval  = pc_i;
    end else if (any_illegal) begin
      exc.valid = 1'b1;
      exc.cause = CauseIllegal;
      exc.tval  = AddrW'(syl_i[0][31:0]);
    end
  end

  // BYPASS SOURCES
  // Worked out here so that a source in E2 to C is qualified by one gate.
  // Only the member of a pair that will write the destination drives the
  // bypass. A marked split duplicate drives its original's value.
  logic [NumAslots-1:0] fwd_reg;
  logic [NumAslots-1:0] fwd_acc;
  logic [NumLslots-1:0] fwd_load;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      logic forwards;
      forwards   = aop[s].valid && aop[s].wb_owner;
      fwd_reg[s] = forwards && aop[s].wr_reg && reg_idx(aop[s].dst) != '0;
      fwd_acc[s] = forwards && aop[s].wr_acc;
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      fwd_load[l] = lop[l].wr_reg && reg_idx(lop[l].reg_idx) != '0;
    end
  end

  // BREAKPOINTS
  // Matched here and carried to C, so a replayed bundle matches again.
  logic [NumBreak-1:0] break_hit;

  always_comb begin
    for (int unsigned i = 0; i < NumBreak; i++) begin
      break_hit[i] = break_en_i[i] && pc_i[PcW-1:1] == break_pc_i[i][PcW-1:1];
    end
  end

  // BUNDLE RECORD
  logic [PcW-1:0] offset_bytes;

  assign offset_bytes = PcW'(signed'(bop.offset)) << 1;

  always_comb begin
    bundle_o = '0;
    bundle_o.pc = pc_i;
    bundle_o.fall_pc = pc_i + PcW'(nsyl_i) * PcW'(SylW / 8);
    bundle_o.seq_npc = seq_npc_i;
    bundle_o.pred_npc = pred_npc_i;
    bundle_o.next_pc = seq_npc_i;
    bundle_o.loop_cnt = loop_cnt_i;
    bundle_o.exc = exc;
    bundle_o.b_target = pc_i + offset_bytes;
    bundle_o.break_hit = break_hit;
    // An excepting bundle carries no operation, so it reads, writes and redirects nothing.
    if (valid_i && !exc.valid) begin
      bundle_o.aop = aop;
      bundle_o.lop = lop;
      for (int unsigned l = 0; l < NumLslots; l++) begin
        bundle_o.lsyl[l] = routed[ls_slot_code(l)];
      end
      bundle_o.bop = bop;
      bundle_o.fwd_reg = fwd_reg;
      bundle_o.fwd_acc = fwd_acc;
      bundle_o.fwd_load = fwd_load;
    end
  end

endmodule
