// Unchecked bits of the registers and accumulators with their schedule checks.
module nd_unchecked
  import nd_pkg::*;
  import nd_commit_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [       DepthW-1:0]            depth_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the register fields of the decoded syllables are used here.
    input  aop_t [    NumAslots-1:0]            aop_i,
    input  lop_t [    NumLslots-1:0]            lop_i,
    input  bop_t                                bop_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [    NumAslots-1:0]            split_orig_i,
    input  logic [    NumAslots-1:0]            split_dup_i,
    input  logic                                commit_i,
    input  logic                                drop_i,
    input  logic [       DepthW-1:0]            drop_depth_i,
    output logic [NumCheckSlots-1:0]            bad_o,
    output logic [NumCheckSlots-1:0][AddrW-1:0] tval_o,
    output logic [    NumAslots-1:0]            orig_dst_bad_o,
    output logic [      NumRegs-1:0]            reg_set_o,
    output logic [       NumAcc-1:0]            acc_set_o
);

  localparam int unsigned BSlot = NumAslots + NumLslots;

  logic [  NumRegs-1:0]              reg_set_q;
  logic [  NumRegs-1:0][ DepthW-1:0] reg_depth_q;
  logic [  NumRegs-1:0][TrfIdxW-1:0] reg_entry_q;
  logic [   NumAcc-1:0]              acc_set_q;
  logic [   NumAcc-1:0][ DepthW-1:0] acc_depth_q;
  logic [   NumAcc-1:0][TrfIdxW-1:0] acc_entry_q;

  logic [  NumRegs-1:0]              reg_set_d;
  logic [  NumRegs-1:0][ DepthW-1:0] reg_depth_d;
  logic [  NumRegs-1:0][TrfIdxW-1:0] reg_entry_d;
  logic [   NumAcc-1:0]              acc_set_d;
  logic [   NumAcc-1:0][ DepthW-1:0] acc_depth_d;
  logic [   NumAcc-1:0][TrfIdxW-1:0] acc_entry_d;

  logic [  NumRegs-1:0]              reg_hot;  // unchecked at the current depth
  logic [   NumAcc-1:0]              acc_hot;
  logic [  NumRegs-1:0]              reg_closing;  // closed by a split duplicate of this bundle
  logic [   NumAcc-1:0]              acc_closing;
  logic [NumAslots-1:0][NumRegs-1:0] reg_hot_slot;  // without the bits the slot closes itself
  logic [NumAslots-1:0][ NumAcc-1:0] acc_hot_slot;

  // verilator lint_off UNUSEDSIGNAL
  // The proof build has fewer registers than the field can name.
  function automatic logic [RegAddrW-1:0] reg_idx(logic [RegFieldW-1:0] field);
    return field[RegAddrW-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [AddrW-1:0] reg_tval(logic [RegAddrW-1:0] index);
    return AddrW'(index);
  endfunction

  function automatic logic [AddrW-1:0] acc_tval(logic [AccIdxW-1:0] index);
    return AddrW'(index) | (AddrW'(1) << TvalAccBit);
  endfunction

  // HOT BITS
  always_comb begin
    for (int r = 0; r < NumRegs; r++) begin
      reg_hot[r] = reg_set_q[r] && reg_depth_q[r] == depth_i;
      reg_closing[r] = 1'b0;
      for (int s = 0; s < NumAslots; s++) begin
        reg_hot_slot[s][r] = reg_hot[r] && !(split_dup_i[s] && reg_entry_q[r] == aop_i[s].refreg);
        if (split_dup_i[s] && aop_i[s].wr_reg && reg_idx(
                aop_i[s].dst
            ) == RegAddrW'(r) && reg_entry_q[r] == aop_i[s].refreg) begin
          reg_closing[r] = 1'b1;
        end
      end
    end
    for (int a = 0; a < NumAcc; a++) begin
      acc_hot[a] = acc_set_q[a] && acc_depth_q[a] == depth_i;
      acc_closing[a] = 1'b0;
      for (int s = 0; s < NumAslots; s++) begin
        acc_hot_slot[s][a] = acc_hot[a] && !(split_dup_i[s] && acc_entry_q[a] == aop_i[s].refreg);
        if (split_dup_i[s] && aop_i[s].wr_acc && aop_i[s].dst[AccIdxW-1:0] == AccIdxW'(a) &&
            acc_entry_q[a] == aop_i[s].refreg) begin
          acc_closing[a] = 1'b1;
        end
      end
    end
  end

  // ACCESS CHECKS
  // Every access is checked in a fixed order and the first hit of a slot
  // gives its TVAL: sources, accumulator read, then the destination. A split
  // original does not write its destination, but it may not name one that is
  // unchecked at any depth, because the bit holds one tag only. That case is
  // reported with the pair fields.
  always_comb begin
    bad_o          = '0;
    tval_o         = '0;
    orig_dst_bad_o = '0;

    for (int s = 0; s < NumAslots; s++) begin
      logic [RegAddrW-1:0] dst_reg;
      logic [ AccIdxW-1:0] dst_acc;
      dst_reg = reg_idx(aop_i[s].dst);
      dst_acc = aop_i[s].dst[AccIdxW-1:0];
      if (aop_i[s].valid) begin
        orig_dst_bad_o[s] = split_orig_i[s] &&
            ((aop_i[s].wr_acc && acc_set_q[dst_acc] && !acc_closing[dst_acc]) ||
             (aop_i[s].wr_reg && reg_set_q[dst_reg] && !reg_closing[dst_reg]));
        if (!split_orig_i[s] && aop_i[s].wr_acc && acc_hot_slot[s][dst_acc]) begin
          bad_o[s]  = 1'b1;
          tval_o[s] = acc_tval(dst_acc);
        end
        if (!split_orig_i[s] && aop_i[s].wr_reg && reg_hot_slot[s][dst_reg]) begin
          bad_o[s]  = 1'b1;
          tval_o[s] = reg_tval(dst_reg);
        end
        if (aop_i[s].rd_acc && acc_hot_slot[s][aop_i[s].acc_src]) begin
          bad_o[s]  = 1'b1;
          tval_o[s] = acc_tval(aop_i[s].acc_src);
        end
        if (aop_i[s].rd_src3 && reg_hot_slot[s][reg_idx(aop_i[s].src3)]) begin
          bad_o[s]  = 1'b1;
          tval_o[s] = reg_tval(reg_idx(aop_i[s].src3));
        end
        if (aop_i[s].rd_src2 && reg_hot_slot[s][reg_idx(aop_i[s].src2)]) begin
          bad_o[s]  = 1'b1;
          tval_o[s] = reg_tval(reg_idx(aop_i[s].src2));
        end
        if (aop_i[s].rd_src1 && reg_hot_slot[s][reg_idx(aop_i[s].src1)]) begin
          bad_o[s]  = 1'b1;
          tval_o[s] = reg_tval(reg_idx(aop_i[s].src1));
        end
      end
    end

    for (int l = 0; l < NumLslots; l++) begin
      logic [RegAddrW-1:0] first;
      logic [RegAddrW-1:0] second;
      first  = reg_idx(lop_i[l].reg_idx);
      second = first | RegAddrW'(1);
      if (lop_i[l].valid) begin
        if ((lop_i[l].wr_pair || lop_i[l].rd_pair) && reg_hot[second]) begin
          bad_o[NumAslots+l]  = 1'b1;
          tval_o[NumAslots+l] = reg_tval(second);
        end
        if ((lop_i[l].wr_reg || lop_i[l].rd_reg) && reg_hot[first]) begin
          bad_o[NumAslots+l]  = 1'b1;
          tval_o[NumAslots+l] = reg_tval(first);
        end
      end
    end

    if (bop_i.valid) begin
      if (bop_i.wr_reg && reg_hot[reg_idx(bop_i.rd)]) begin
        bad_o[BSlot]  = 1'b1;
        tval_o[BSlot] = reg_tval(reg_idx(bop_i.rd));
      end
      if (bop_i.rd_reg && reg_hot[reg_idx(bop_i.rs)]) begin
        bad_o[BSlot]  = 1'b1;
        tval_o[BSlot] = reg_tval(reg_idx(bop_i.rs));
      end
    end
  end

  // UPDATE ON COMMIT
  always_comb begin
    reg_set_d   = reg_set_q;
    reg_depth_d = reg_depth_q;
    reg_entry_d = reg_entry_q;
    acc_set_d   = acc_set_q;
    acc_depth_d = acc_depth_q;
    acc_entry_d = acc_entry_q;
    if (commit_i) begin
      if (drop_i) begin
        for (int r = 0; r < NumRegs; r++) begin
          if (reg_depth_q[r] == drop_depth_i) reg_set_d[r] = 1'b0;
        end
        for (int a = 0; a < NumAcc; a++) begin
          if (acc_depth_q[a] == drop_depth_i) acc_set_d[a] = 1'b0;
        end
      end
      reg_set_d = reg_set_d & ~reg_closing;
      acc_set_d = acc_set_d & ~acc_closing;
      for (int s = 0; s < NumAslots; s++) begin
        if (split_orig_i[s] && aop_i[s].wr_reg && reg_idx(aop_i[s].dst) != '0) begin
          reg_set_d[reg_idx(aop_i[s].dst)]   = 1'b1;
          reg_depth_d[reg_idx(aop_i[s].dst)] = depth_i;
          reg_entry_d[reg_idx(aop_i[s].dst)] = aop_i[s].refreg;
        end
        if (split_orig_i[s] && aop_i[s].wr_acc) begin
          acc_set_d[aop_i[s].dst[AccIdxW-1:0]]   = 1'b1;
          acc_depth_d[aop_i[s].dst[AccIdxW-1:0]] = depth_i;
          acc_entry_d[aop_i[s].dst[AccIdxW-1:0]] = aop_i[s].refreg;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_set_q   <= '0;
      reg_depth_q <= '0;
      reg_entry_q <= '0;
      acc_set_q   <= '0;
      acc_depth_q <= '0;
      acc_entry_q <= '0;
    end else begin
      reg_set_q   <= reg_set_d;
      reg_depth_q <= reg_depth_d;
      reg_entry_q <= reg_entry_d;
      acc_set_q   <= acc_set_d;
      acc_depth_q <= acc_depth_d;
      acc_entry_q <= acc_entry_d;
    end
  end

  assign reg_set_o = reg_set_q;
  assign acc_set_o = acc_set_q;

endmodule
