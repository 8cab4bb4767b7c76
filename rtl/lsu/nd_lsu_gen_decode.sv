// Generator fields of a raw load-store syllable.
module nd_lsu_gen_decode
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input  logic        [SylW-1:0] syl_i,
    input  logic                   valid_i,
    output gen_fields_t            fields_o
);

  logic [OpcodeW-1:0] opcode;

  assign opcode = syl_opcode(syl_i);

  // Only the opcode is checked. An illegal syllable reaches R as zero, which decodes as no access.
  assign fields_o = '{
          ld: valid_i && opcode == OpLd,
          st: valid_i && opcode == OpSt,
          ptr: syl_i[LPtrLsb+:PtrIdxW],
          amode: amode_e'(syl_i[LModeLsb+:2]),
          circ: syl_i[LCircBit],
          mod_idx: syl_i[LModLsb+:PtrIdxW],
          offset: syl_i[LOffLsb+:16]
      };

  // register, size and slot fields
  logic unused_syl;
  assign unused_syl = ^{syl_i[SylW-1:SlotLsb], syl_i[OpcodeLsb-1:LRegLsb],
                        syl_i[LPtrLsb-1:LModeLsb+2], syl_i[LModLsb-1:16]};

endmodule
