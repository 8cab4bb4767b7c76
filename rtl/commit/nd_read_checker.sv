// Reads of unchecked registers and accumulators, kept from the pair rules and bound into nd_commit.
module nd_read_checker
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   valid_i,
    input logic                   commit_i,
    input logic                   trap_i,
    input cause_e                 cause_i,
    input logic   [   DepthW-1:0] depth_i,
    // verilator lint_off UNUSEDSIGNAL
    input aop_t   [NumAslots-1:0] aop_i,
    input lop_t   [NumLslots-1:0] lop_i,
    input bop_t                   bop_i
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  typedef struct packed {
    logic               open;
    logic [DepthW-1:0]  depth;
    logic [TrfIdxW-1:0] entry;
  } open_t;

  function automatic logic unsafe(open_t state, logic [DepthW-1:0] depth, logic closer,
                                  logic [TrfIdxW-1:0] entry);
    return state.open && state.depth == depth && !(closer && state.entry == entry);
  endfunction

  // PAIRS OF THE BUNDLE AT C
  // A same-bundle pair is found from the syllables alone: the partner on
  // slot RefFU has the other mod, the same opcode and RefReg, and names
  // this slot back.
  logic [NumAslots-1:0] same;
  logic [NumAslots-1:0] split_orig;
  logic [NumAslots-1:0] split_dup;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      same[s] = 1'b0;
      for (int unsigned p = 0; p < NumAslots; p++) begin
        if (p != s && 32'(aop_i[s].reffu) == p && aop_i[p].valid && aop_i[p].mod != aop_i[s].mod
            && 32'(aop_i[p].reffu) == s && aop_i[p].opcode == aop_i[s].opcode
            && aop_i[p].refreg == aop_i[s].refreg) begin
          same[s] = 1'b1;
        end
      end
      split_orig[s] = aop_i[s].valid && !aop_i[s].mod && !same[s];
      split_dup[s]  = aop_i[s].valid && aop_i[s].mod && !same[s];
    end
  end

  // OPEN DESTINATIONS
  // Closes first, then opens, so a destination reopened in one bundle stays
  // open. TRFDROP closes the depth it names, not the entries its own bundle opens.
  open_t [NumRegs-1:0] reg_open_q;
  open_t [ NumAcc-1:0] acc_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_open_q <= '0;
      acc_open_q <= '0;
    end else if (commit_i) begin
      for (int unsigned s = 0; s < NumAslots; s++) begin
        if (split_dup[s] && aop_i[s].wr_reg) reg_open_q[reg_idx(aop_i[s].dst)] <= '0;
        if (split_dup[s] && aop_i[s].wr_acc) acc_open_q[acc_idx(aop_i[s].dst)] <= '0;
      end
      if (bop_i.valid && bop_i.opcode == OpTrfdrop) begin
        for (int unsigned r = 0; r < NumRegs; r++) begin
          if (reg_open_q[r].depth == bop_i.offset[DepthW-1:0]) reg_open_q[r] <= '0;
        end
        for (int unsigned a = 0; a < NumAcc; a++) begin
          if (acc_open_q[a].depth == bop_i.offset[DepthW-1:0]) acc_open_q[a] <= '0;
        end
      end
      for (int unsigned s = 0; s < NumAslots; s++) begin
        if (split_orig[s] && aop_i[s].wr_reg && reg_idx(aop_i[s].dst) != '0) begin
          reg_open_q[reg_idx(aop_i[s].dst)] <=
              '{open: 1'b1, depth: depth_i, entry: aop_i[s].refreg};
        end
        if (split_orig[s] && aop_i[s].wr_acc) begin
          acc_open_q[acc_idx(aop_i[s].dst)] <=
              '{open: 1'b1, depth: depth_i, entry: aop_i[s].refreg};
        end
      end
    end
  end

  // SOURCES OF THE BUNDLE AT C
  logic bad_read;

  always_comb begin
    bad_read = 1'b0;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (aop_i[s].valid) begin
        if (aop_i[s].rd_src1 && unsafe(
                reg_open_q[reg_idx(aop_i[s].src1)], depth_i, split_dup[s], aop_i[s].refreg
            )) begin
          bad_read = 1'b1;
        end
        if (aop_i[s].rd_src2 && unsafe(
                reg_open_q[reg_idx(aop_i[s].src2)], depth_i, split_dup[s], aop_i[s].refreg
            )) begin
          bad_read = 1'b1;
        end
        if (aop_i[s].rd_src3 && unsafe(
                reg_open_q[reg_idx(aop_i[s].src3)], depth_i, split_dup[s], aop_i[s].refreg
            )) begin
          bad_read = 1'b1;
        end
        if (aop_i[s].rd_acc && unsafe(
                acc_open_q[aop_i[s].acc_src], depth_i, split_dup[s], aop_i[s].refreg
            )) begin
          bad_read = 1'b1;
        end
      end
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      if (lop_i[l].valid && lop_i[l].rd_reg && unsafe(
              reg_open_q[reg_idx(lop_i[l].reg_idx)], depth_i, 1'b0, '0
          )) begin
        bad_read = 1'b1;
      end
      if (lop_i[l].valid && lop_i[l].rd_pair && unsafe(
              reg_open_q[reg_idx(lop_i[l].reg_idx|RegFieldW'(1))], depth_i, 1'b0, '0
          )) begin
        bad_read = 1'b1;
      end
    end
    if (bop_i.valid && bop_i.rd_reg && unsafe(
            reg_open_q[reg_idx(bop_i.rs)], depth_i, 1'b0, '0
        )) begin
      bad_read = 1'b1;
    end
  end

  // A read of an open register or accumulator never commits. The bundle
  // traps instead, with the schedule violation unless an earlier cause wins.
  a_read_checked :
  assert property (!(commit_i && bad_read))
  else $error("bundle committed a read of an unchecked register or accumulator");

  c_read_trapped :
  cover property (valid_i && trap_i && bad_read && cause_i == CauseSchedule);

endmodule
