// B slot at E1, resolving branches and loop setup and forming the link value.
module nd_bslot
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input  logic                      valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  bundle_t                   bundle_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [Xlen-1:0] rs_i,
    output logic           [ PcW-1:0] next_pc_o,
    output logic                      taken_o,
    output logic           [ PcW-1:0] target_o,
    output loop_snap_t                loop_cnt_o,
    output logic           [Xlen-1:0] link_o,
    output logic                      redirect_o,
    output loop_redirect_t            redirect_loop_o
);

  // verilator lint_off UNUSEDSIGNAL
  bop_t bop;
  // verilator lint_on UNUSEDSIGNAL
  assign bop = bundle_i.bop;

  // CONDITION
  logic rs_zero;
  logic rs_neg;
  logic cond_true;

  assign rs_zero = (rs_i == '0);
  assign rs_neg  = rs_i[Xlen-1];

  always_comb begin
    unique case (bop.cond)
      CondAlways: cond_true = 1'b1;
      CondEqz: cond_true = rs_zero;
      CondNez: cond_true = !rs_zero;
      CondLtz: cond_true = rs_neg;
      CondGez: cond_true = !rs_neg;
      CondGtz: cond_true = !rs_neg && !rs_zero;
      CondLez: cond_true = rs_neg || rs_zero;
      default: cond_true = 1'b0;
    endcase
  end

  // NEXT PC
  logic [PcW-1:0] reg_target;
  logic [LoopCntW-1:0] loop_count;
  logic is_loop;

  assign reg_target = PcW'(rs_i) & ~PcW'(1);
  assign is_loop = bop.valid && bop.opcode == OpLoop;

  // A count of zero runs the body once, as a count of one does.
  always_comb begin
    loop_count = bop.loop_reg ? LoopCntW'(rs_i) : bop.loop_count;
    if (loop_count == '0) begin
      loop_count = LoopCntW'(1);
    end
  end

  always_comb begin
    next_pc_o = bundle_i.seq_npc;
    taken_o = 1'b0;
    target_o = bundle_i.b_target;
    loop_cnt_o = bundle_i.loop_cnt;
    if (bop.valid) begin
      unique case (bop.opcode)
        OpBr: begin
          taken_o = cond_true;
          if (cond_true) begin
            next_pc_o = bundle_i.b_target;
          end
        end
        OpCall: begin
          taken_o   = 1'b1;
          next_pc_o = bundle_i.b_target;
        end
        OpJr, OpCallr: begin
          taken_o   = 1'b1;
          target_o  = reg_target;
          next_pc_o = reg_target;
        end
        OpLoop: begin
          next_pc_o = bundle_i.fall_pc;
          loop_cnt_o[bop.loop_idx] = loop_count;
        end
        default: ;
      endcase
    end
  end

  assign link_o = Xlen'(bundle_i.fall_pc);

  // REDIRECT
  // LOOP always restarts fetch so that fetch loads the new bounds.
  assign redirect_o = valid_i && (is_loop || next_pc_o != bundle_i.pred_npc);

  always_comb begin
    redirect_loop_o = '0;
    redirect_loop_o.count = loop_cnt_o;
    if (is_loop) begin
      redirect_loop_o.load_bounds[bop.loop_idx] = 1'b1;
      redirect_loop_o.start_pc[bop.loop_idx] = bundle_i.fall_pc;
      redirect_loop_o.end_pc[bop.loop_idx] = bundle_i.pc + (PcW'(bop.loop_end) << 1);
    end
  end

endmodule
