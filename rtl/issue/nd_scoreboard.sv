// Issue interlock of the bundle in D.
module nd_scoreboard
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  logic    d_valid_i,
    input  bundle_t d_bundle_i,
    input  logic    r_valid_i,
    input  bundle_t r_bundle_i,
    input  logic    e1_valid_i,
    input  bundle_t e1_bundle_i,
    input  logic    e2_valid_i,
    input  bundle_t e2_bundle_i,
    input  logic    e3_valid_i,
    input  bundle_t e3_bundle_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    stall_o
);

  localparam int unsigned NumTracked = 4;  // R, E1, E2 and E3

  typedef logic [NumRegs-1:0] reg_mask_t;
  typedef logic [NumAcc-1:0] acc_mask_t;

  // PENDING WRITES OF ONE STAGE
  // The late masks name writers whose result will not be in the bypass when a
  // bundle issued now reaches E1. B-slot reads wait for every writer.
  // verilator lint_off UNUSEDSIGNAL
  function automatic void pending(input logic live, input bundle_t b, input int unsigned stage,
                                  output reg_mask_t reg_late, output reg_mask_t reg_any,
                                  output acc_mask_t acc_late);
    reg_late = '0;
    reg_any  = '0;
    acc_late = '0;
    if (live) begin
      for (int unsigned s = 0; s < NumAslots; s++) begin
        if (b.aop[s].valid && b.aop[s].wb_owner) begin
          if (b.aop[s].wr_reg) begin
            reg_any[reg_idx(b.aop[s].dst)] = 1'b1;
            if (32'(b.aop[s].latency) > stage) begin
              reg_late[reg_idx(b.aop[s].dst)] = 1'b1;
            end
          end
          if (b.aop[s].wr_acc && 32'(b.aop[s].latency) > stage) begin
            acc_late[acc_idx(b.aop[s].dst)] = 1'b1;
          end
        end
      end
      for (int unsigned l = 0; l < NumLslots; l++) begin
        if (b.lop[l].wr_reg) begin
          reg_any[reg_idx(b.lop[l].reg_idx)] = 1'b1;
          if (32'(LatLoad) > stage) begin
            reg_late[reg_idx(b.lop[l].reg_idx)] = 1'b1;
          end
        end
        if (b.lop[l].wr_pair) begin
          reg_any[reg_idx(reg_next(b.lop[l].reg_idx))] = 1'b1;
          if (32'(LatLoad) > stage) begin
            reg_late[reg_idx(reg_next(b.lop[l].reg_idx))] = 1'b1;
          end
        end
      end
      if (b.bop.wr_reg) begin
        reg_any[reg_idx(b.bop.rd)]  = 1'b1;
        reg_late[reg_idx(b.bop.rd)] = 1'b1;
      end
    end
    // r0 is never pending
    reg_late[0] = 1'b0;
    reg_any[0]  = 1'b0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  reg_mask_t [NumTracked-1:0] reg_late;
  reg_mask_t [NumTracked-1:0] reg_any;
  acc_mask_t [NumTracked-1:0] acc_late;

  always_comb begin
    pending(r_valid_i, r_bundle_i, StageR, reg_late[0], reg_any[0], acc_late[0]);
    pending(e1_valid_i, e1_bundle_i, StageE1, reg_late[1], reg_any[1], acc_late[1]);
    pending(e2_valid_i, e2_bundle_i, StageE2, reg_late[2], reg_any[2], acc_late[2]);
    pending(e3_valid_i, e3_bundle_i, StageE3, reg_late[3], reg_any[3], acc_late[3]);
  end

  reg_mask_t reg_busy;
  reg_mask_t reg_busy_branch;
  acc_mask_t acc_busy;

  always_comb begin
    reg_busy = '0;
    reg_busy_branch = '0;
    acc_busy = '0;
    for (int unsigned t = 0; t < NumTracked; t++) begin
      reg_busy |= reg_late[t];
      reg_busy_branch |= reg_any[t];
      acc_busy |= acc_late[t];
    end
  end

  // OPERANDS OF THE BUNDLE IN D
  logic operand_wait;
  logic interval_wait;

  always_comb begin
    operand_wait  = 1'b0;
    interval_wait = 1'b0;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (d_bundle_i.aop[s].rd_src1 && reg_busy[reg_idx(d_bundle_i.aop[s].src1)]) begin
        operand_wait = 1'b1;
      end
      if (d_bundle_i.aop[s].rd_src2 && reg_busy[reg_idx(d_bundle_i.aop[s].src2)]) begin
        operand_wait = 1'b1;
      end
      if (d_bundle_i.aop[s].rd_src3 && reg_busy[reg_idx(d_bundle_i.aop[s].src3)]) begin
        operand_wait = 1'b1;
      end
      if (d_bundle_i.aop[s].rd_acc && acc_busy[d_bundle_i.aop[s].acc_src]) begin
        operand_wait = 1'b1;
      end
      // two-pass multiplies keep the slot's lanes for a second cycle
      if (r_valid_i && r_bundle_i.aop[s].valid && r_bundle_i.aop[s].long_mul
          && d_bundle_i.aop[s].valid && d_bundle_i.aop[s].opclass == OpcMac) begin
        interval_wait = 1'b1;
      end
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      if (d_bundle_i.lop[l].rd_reg && reg_busy[reg_idx(d_bundle_i.lop[l].reg_idx)]) begin
        operand_wait = 1'b1;
      end
      if (d_bundle_i.lop[l].rd_pair && reg_busy[reg_idx(reg_next(d_bundle_i.lop[l].reg_idx))]) begin
        operand_wait = 1'b1;
      end
    end
    if (d_bundle_i.bop.rd_reg && reg_busy_branch[reg_idx(d_bundle_i.bop.rs)]) begin
      operand_wait = 1'b1;
    end
  end

  assign stall_o = d_valid_i && (operand_wait || interval_wait);

endmodule
