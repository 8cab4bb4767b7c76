// Operation kinds and widths inside one arithmetic slot.
package nd_aslot_pkg;
  import nd_pkg::*;

  // WIDTHS
  localparam int unsigned LaneW = HalfW + 1;  // lane operand with its sign control bit
  localparam int unsigned ProdW = 2 * LaneW;  // one lane product
  localparam int unsigned TermW = ProdW + 1;  // sum of two lane products
  localparam int unsigned LongW = 2 * Xlen + 2;  // 32x32 product with Q31 rounding
  localparam int unsigned AmountW = RegFieldW;  // EXTR shift amount field

  typedef enum logic [3:0] {
    KindNone  = 4'd0,
    KindAlu   = 4'd1,   // ALU and shifter, final at E2
    KindMul   = 4'd2,
    KindMul2q = 4'd3,
    KindCmulq = 4'd4,
    KindMac   = 4'd5,
    KindMac2s = 4'd6,
    KindCmacr = 4'd7,
    KindCmaci = 4'd8,
    KindMac32 = 4'd9,
    KindMul32 = 4'd10,
    KindAccw  = 4'd11,
    KindAccr  = 4'd12,
    KindAccrh = 4'd13,
    KindExtr  = 4'd14,
    KindFma   = 4'd15   // final only at C
  } kind_e;

  function automatic kind_e op_kind(logic [OpcodeW-1:0] opcode);
    unique case (opcode)
      OpMul: return KindMul;
      OpMul2q: return KindMul2q;
      OpCmulq: return KindCmulq;
      OpMac: return KindMac;
      OpMac2s: return KindMac2s;
      OpCmacr: return KindCmacr;
      OpCmaci: return KindCmaci;
      OpMac32: return KindMac32;
      OpMul32: return KindMul32;
      OpAccw: return KindAccw;
      OpAccr: return KindAccr;
      OpAccrh: return KindAccrh;
      OpExtr: return KindExtr;
      OpFmadd, OpFmsub, OpFnmsub, OpFnmadd, OpFadd, OpFsub, OpFmul: return KindFma;
      default: return (aop_class(opcode) == OpcFma) ? KindNone : KindAlu;
    endcase
  endfunction

  // uses both lanes in two consecutive cycles
  function automatic logic two_pass(kind_e kind);
    return kind inside {KindCmulq, KindMac32, KindMul32};
  endfunction

  // final only at C
  function automatic logic long_product(kind_e kind);
    return kind inside {KindMac32, KindMul32};
  endfunction

  function automatic logic mac_kind(kind_e kind);
    return !(kind inside {KindNone, KindAlu, KindFma});
  endfunction

  function automatic logic writes_acc(kind_e kind);
    return kind inside {KindMac, KindMac2s, KindCmacr, KindCmaci, KindMac32, KindAccw};
  endfunction

endpackage
