// Decoder of one syllable of a given slot class.
module nd_decode
  import nd_pkg::*;
  import nd_core_pkg::*;
#(
    parameter syl_kind_e Kind = KindArith
) (
    input  logic            present_i,
    input  logic [SylW-1:0] syl_i,
    output aop_t            aop_o,
    output lop_t            lop_o,
    output bop_t            bop_o,
    output logic            illegal_o
);

  function automatic logic reg_ok(logic [RegFieldW-1:0] field);
    return 32'(field) < NumRegs;
  endfunction

  logic [OpcodeW-1:0] opcode;
  assign opcode = syl_opcode(syl_i);

  if (Kind == KindArith) begin : g_arith

    aop_t op;
    logic known;
    logic imm_ok;
    logic regs_ok;
    logic frm_ok;

    always_comb begin
      op = '0;
      known = 1'b1;
      op.valid = present_i;
      op.opcode = aop_e'(opcode);
      op.opclass = aop_class(opcode);
      op.dst = syl_i[ADstLsb+:RegFieldW];
      op.src1 = syl_i[ASrc1Lsb+:RegFieldW];
      op.use_imm = syl_i[AImmBit];
      op.imm = syl_i[AImmLsb+:ImmW];
      op.mod = syl_i[AModBit];
      op.refreg = syl_i[ARefRegLsb+:TrfIdxW];
      op.reffu = syl_i[ARefFuLsb+:FuIdW];
      if (!op.use_imm) begin
        op.src2 = syl_i[ASrc2Lsb+:RegFieldW];
        op.src3 = syl_i[ASrc3Lsb+:RegFieldW];
        op.ctl  = syl_i[ACtlLsb+:CtlW];
      end
      op.latency = LatShort;

      unique case (opcode)
        // ALU and shifter
        OpAdd, OpSub, OpAdds, OpSubs, OpAnd, OpOr, OpXor, OpAndn, OpCmpeq, OpCmplt, OpCmpltu,
        OpMin, OpMax, OpMinu, OpMaxu, OpAdd2, OpSub2, OpAdds2, OpSubs2, OpSll, OpSrl, OpSra,
        OpRor, OpSlls, OpSll2, OpSrl2, OpSra2, OpSlls2: begin
          op.wr_reg  = 1'b1;
          op.rd_src1 = 1'b1;
          op.rd_src2 = !op.use_imm;
        end
        OpAbs, OpAbss, OpCls, OpClz: begin
          op.wr_reg  = 1'b1;
          op.rd_src1 = 1'b1;
        end
        OpSel: begin
          op.wr_reg  = 1'b1;
          op.rd_src1 = 1'b1;
          op.rd_src2 = !op.use_imm;
          op.rd_src3 = !op.use_imm;
        end
        OpLui: begin
          op.wr_reg = 1'b1;
        end

        // MAC class, register results
        OpMul, OpMul2q: begin
          op.wr_reg  = 1'b1;
          op.rd_src1 = 1'b1;
          op.rd_src2 = 1'b1;
          op.latency = LatMac;
        end
        OpCmulq: begin
          op.wr_reg   = 1'b1;
          op.rd_src1  = 1'b1;
          op.rd_src2  = 1'b1;
          op.latency  = LatMac;
          op.long_mul = 1'b1;
        end
        OpMul32: begin
          op.wr_reg   = 1'b1;
          op.rd_src1  = 1'b1;
          op.rd_src2  = 1'b1;
          op.latency  = LatLong;
          op.long_mul = 1'b1;
        end

        // MAC class, accumulating
        // With CtlZero the sum starts from zero, so the accumulator is not read.
        OpMac, OpMac2s, OpCmacr, OpCmaci: begin
          op.wr_acc  = 1'b1;
          op.rd_acc  = !op.ctl[CtlZero];
          op.acc_src = acc_idx(op.dst);
          op.rd_src1 = 1'b1;
          op.rd_src2 = 1'b1;
          op.latency = LatMac;
        end
        OpMac32: begin
          op.wr_acc   = 1'b1;
          op.rd_acc   = !op.ctl[CtlZero];
          op.acc_src  = acc_idx(op.dst);
          op.rd_src1  = 1'b1;
          op.rd_src2  = 1'b1;
          op.latency  = LatLong;
          op.long_mul = 1'b1;
        end
        OpAccw: begin
          op.wr_acc  = 1'b1;
          op.rd_acc  = !op.ctl[CtlZero];
          op.acc_src = acc_idx(op.dst);
          op.rd_src1 = 1'b1;
          op.latency = LatMac;
        end

        // MAC class, accumulator reads
        // EXTR takes its shift amount from the src2 field itself, not from a register.
        OpAccr, OpAccrh, OpExtr: begin
          op.wr_reg  = 1'b1;
          op.rd_acc  = 1'b1;
          op.acc_src = acc_idx(op.src1);
          op.latency = LatMac;
        end

        // FMA class
        OpFmadd, OpFmsub, OpFnmsub, OpFnmadd, OpFadd, OpFsub, OpFmul: begin
          op.wr_reg  = 1'b1;
          op.rd_src1 = 1'b1;
          op.rd_src2 = 1'b1;
          op.rd_src3 = op.opcode inside {OpFmadd, OpFmsub, OpFnmsub, OpFnmadd};
          op.latency = LatLong;
        end

        default: known = 1'b0;
      endcase

      if (!present_i || !known) begin
        op = '0;
      end
    end

    // Only the ALU and shifter take an immediate, and LUI needs one.
    assign imm_ok = op.use_imm ? (op.opclass inside {OpcAlu, OpcShf}) : (op.opcode != OpLui);
    assign regs_ok = (!op.wr_reg || reg_ok(
        op.dst
    )) && (!op.rd_src1 || reg_ok(
        op.src1
    )) && (!op.rd_src2 || reg_ok(
        op.src2
    )) && (!op.rd_src3 || reg_ok(
        op.src3
    ));

    // rounding modes 4 to 6 are undefined
    assign frm_ok = op.opclass != OpcFma || op.ctl[CtlFrmLsb+:FrmW] inside {FrmRne, FrmRtz, FrmRdn,
        FrmRup, FrmDyn};

    assign aop_o = op;
    assign lop_o = '0;
    assign bop_o = '0;
    assign illegal_o = present_i && !(known && imm_ok && regs_ok && frm_ok);

  end else if (Kind == KindLs) begin : g_ls

    lop_t op;
    logic known;
    logic unused_zero;  // every field the opcode does not use is zero
    logic pair_ok;

    always_comb begin
      op = '0;
      known = 1'b1;
      unused_zero = 1'b1;
      op.valid = present_i;
      op.opcode = lop_e'(opcode);
      op.reg_idx = syl_i[LRegLsb+:RegFieldW];
      op.ptr = syl_i[LPtrLsb+:PtrIdxW];
      op.size = lsize_e'(syl_i[LSizeLsb+:2]);
      op.uns = syl_i[LUnsBit];
      op.amode = amode_e'(syl_i[LModeLsb+:2]);
      op.circ = syl_i[LCircBit];
      op.mod_idx = syl_i[LModLsb+:PtrIdxW];
      op.offset = syl_i[LOffLsb+:16];

      unique case (opcode)
        OpLd, OpSt: begin
          op.wr_reg = (opcode == OpLd);
          op.wr_pair = (opcode == OpLd) && (op.size == SizeD);
          op.rd_reg = (opcode == OpSt);
          op.rd_pair = (opcode == OpSt) && (op.size == SizeD);
          unused_zero = (syl_i[19:16] == '0)
              && (!op.uns || (opcode == OpLd && op.size inside {SizeB, SizeH}))
              && (!op.circ || op.amode inside {AmPostImm, AmPostMod})
              && (op.mod_idx == '0 || op.amode inside {AmPostMod, AmIndex})
              && (op.offset == '0 || op.amode inside {AmOffset, AmPostImm});
        end
        OpPset, OpPget: begin
          op.ptr = '0;
          op.size = SizeB;
          op.uns = 1'b0;
          op.amode = AmOffset;
          op.circ = 1'b0;
          op.mod_idx = '0;
          op.offset = '0;
          op.kind = pkind_e'(syl_i[LKindLsb+:2]);
          op.kind_idx = syl_i[LIdxLsb+:PtrIdxW];
          op.wr_reg = (opcode == OpPget);
          op.rd_reg = (opcode == OpPset);
          unused_zero = (syl_i[26:0] == '0);
        end
        OpPseti: begin
          op = '0;
          op.valid = present_i;
          op.opcode = OpPseti;
          op.kind = pkind_e'(syl_i[LSetKindLsb+:2]);
          op.kind_idx = syl_i[LSetIdxLsb+:PtrIdxW];
          op.imm32 = syl_i[31:0];
          unused_zero = !syl_i[32];
        end
        OpLnop: begin
          op = '0;
          op.valid = present_i;
          op.opcode = OpLnop;
          unused_zero = (syl_i[37:0] == '0);
        end
        default: known = 1'b0;
      endcase

      if (!present_i || !known) begin
        op = '0;
      end
    end

    // A doubleword names an even register, and the pair must exist.
    assign pair_ok = !(op.wr_pair || op.rd_pair) || (!op.reg_idx[0] && reg_ok(
        reg_next(op.reg_idx)
    ));

    assign aop_o = '0;
    assign lop_o = op;
    assign bop_o = '0;
    assign illegal_o = present_i && !(known && unused_zero && pair_ok
        && (!(op.wr_reg || op.rd_reg) || reg_ok(
        op.reg_idx
    )));

  end else begin : g_branch

    bop_t op;
    logic known;

    always_comb begin
      op = '0;
      known = 1'b1;
      op.valid = present_i;
      op.opcode = bop_e'(opcode);
      op.cond = bcond_e'(syl_i[BCondLsb+:3]);
      op.rs = syl_i[BRegLsb+:RegFieldW];
      op.rd = syl_i[BRegLsb+:RegFieldW];
      op.offset = syl_i[BOffLsb+:BOffW];
      op.loop_idx = syl_i[BLoopIdxBit];
      op.loop_reg = syl_i[BLoopRegBit];
      op.loop_end = syl_i[BLoopEndLsb+:BLoopEndW];
      op.loop_count = syl_i[LoopCntW-1:0];
      op.csr = syl_i[BCsrLsb+:CsrAddrW];

      unique case (opcode)
        OpBr: begin
          op.rd_reg = (op.cond != CondAlways);
          known = (syl_i[BCondLsb+:3] != 3'd7) && (op.cond != CondAlways || op.rs == '0);
        end
        OpJr, OpCsrw: op.rd_reg = 1'b1;
        OpCall, OpCsrr: op.wr_reg = 1'b1;
        OpCallr: begin
          op.rs = syl_i[28:23];
          op.rd_reg = 1'b1;
          op.wr_reg = 1'b1;
        end
        OpLoop: op.rd_reg = op.loop_reg;
        OpRte, OpSync, OpHalt, OpTrap, OpTrfdrop, OpBnop: ;
        default: known = 1'b0;
      endcase

      if (!present_i || !known) begin
        op = '0;
      end
    end

    assign aop_o = '0;
    assign lop_o = '0;
    assign bop_o = op;
    assign illegal_o = present_i && !(known && (!op.rd_reg || reg_ok(
        op.rs
    )) && (!op.wr_reg || reg_ok(
        op.rd
    )));

  end

endmodule
