#include <string.h>

#include "nd_model_int.h"

static uint32_t field(uint64_t syl, int lsb, int width)
{
  return (uint32_t)((syl >> lsb) & ((1ull << width) - 1));
}

static int32_t sfield(uint64_t syl, int lsb, int width)
{
  uint32_t v = field(syl, lsb, width);
  uint32_t sign = 1u << (width - 1);
  return (int32_t)((v ^ sign) - sign);
}

/* ARITHMETIC */
static int decode_arith(uint64_t syl, int slot, aop_t *op)
{
  int opcode = (int)field(syl, 38, 6);
  int mac_acc_dst = opcode == 0x33 || opcode == 0x34 || opcode == 0x35 || opcode == 0x36 ||
                    opcode == 0x37 || opcode == 0x39;
  int mac_acc_src = opcode == 0x3a || opcode == 0x3b || opcode == 0x3c;

  memset(op, 0, sizeof(*op));
  op->valid = 1;
  op->slot = slot;
  op->opcode = opcode;
  op->dst = (int)field(syl, 32, 6);
  op->src1 = (int)field(syl, 26, 6);
  op->use_imm = (int)field(syl, 25, 1);
  op->src2 = (int)field(syl, 19, 6);
  op->src3 = (int)field(syl, 13, 6);
  op->ctl = (int)field(syl, 7, 6);
  op->imm = (uint32_t)sfield(syl, 7, 18);
  op->mod = (int)field(syl, 6, 1);
  op->refreg = (int)field(syl, 2, 4);
  op->reffu = (int)field(syl, 0, 2);
  op->partner = -1;

  if (opcode == 0 || opcode == 0x1f || (opcode >= 0x2b && opcode < 0x30) || opcode > 0x3c)
    return 0;
  op->opclass = arith_class(opcode);
  if (op->use_imm && (op->opclass == CLASS_MAC || op->opclass == CLASS_FMA))
    return 0;
  if (op->opclass == CLASS_FMA && (slot == 3 || ((op->ctl & 7) >= 4 && (op->ctl & 7) <= 6)))
    return 0;
  if (opcode == 0x17 && !op->use_imm)
    return 0;
  if (op->use_imm) {
    op->src2 = 0;
    op->src3 = 0;
    op->ctl = 0;
  }

  /* register and accumulator traffic */
  if (op->opclass == CLASS_MAC) {
    op->wr_acc = mac_acc_dst;
    op->wr_reg = !mac_acc_dst;
    if (mac_acc_dst) {
      op->acc_src = op->dst & 7;
      op->rd_acc = !(op->ctl & 8);
      op->rd_src1 = 1;
      op->rd_src2 = opcode != 0x39;
    } else if (mac_acc_src) {
      op->acc_src = op->src1 & 7;
      op->rd_acc = 1;
    } else {
      op->rd_src1 = 1;
      op->rd_src2 = 1;
    }
  } else if (op->opclass == CLASS_FMA) {
    op->wr_reg = 1;
    op->rd_src1 = 1;
    op->rd_src2 = 1;
    op->rd_src3 = opcode <= OP_FNMADD;
  } else {
    op->wr_reg = 1;
    op->rd_src1 = opcode != 0x17;
    op->rd_src2 = !op->use_imm && opcode != 0x10 && opcode != 0x11 && opcode != 0x29 &&
                  opcode != 0x2a;
    op->rd_src3 = !op->use_imm && opcode == 0x12;
  }
  if (op->wr_acc)
    op->dst &= 7;
  return 1;
}

/* LOAD-STORE */
static int decode_lsu(uint64_t syl, int slot, lop_t *op)
{
  memset(op, 0, sizeof(*op));
  op->valid = 1;
  op->slot = slot;
  op->opcode = (int)field(syl, 38, 6);
  op->reg = (int)field(syl, 32, 6);

  switch (op->opcode) {
  case 0x01:
  case 0x02:
    op->ptr = (int)field(syl, 29, 3);
    op->size = (int)field(syl, 27, 2);
    op->uns = (int)field(syl, 26, 1);
    op->amode = (int)field(syl, 24, 2);
    op->circ = (int)field(syl, 23, 1);
    op->mod = (int)field(syl, 20, 3);
    op->offset = sfield(syl, 0, 16);
    if (field(syl, 16, 4) != 0)
      return 0;
    if (op->uns && (op->opcode == 0x02 || op->size >= 2))
      return 0;
    if (op->circ && (op->amode == 0 || op->amode == 3))
      return 0;
    if (op->mod && op->amode < 2)
      return 0;
    if (op->offset && op->amode >= 2)
      return 0;
    if (op->size == 3 && (op->reg & 1))
      return 0;
    op->ptr_update = op->amode == 1 || op->amode == 2;
    return 1;
  case 0x03:
  case 0x05:
    op->kind = (int)field(syl, 30, 2);
    op->index = (int)field(syl, 27, 3);
    return field(syl, 0, 27) == 0;
  case 0x04:
    op->kind = (int)field(syl, 36, 2);
    op->index = (int)field(syl, 33, 3);
    op->imm32 = field(syl, 0, 32);
    op->reg = 0;
    return field(syl, 32, 1) == 0;
  case 0x06:
    op->reg = 0;
    return field(syl, 0, 38) == 0;
  default:
    return 0;
  }
}

/* BRANCH SLOT */
/* Unused B-slot bits are not checked, unlike the load-store fields. */
static int decode_branch(uint64_t syl, bop_t *op, int supervisor)
{
  memset(op, 0, sizeof(*op));
  op->valid = 1;
  op->opcode = (int)field(syl, 38, 6);
  op->cond = (int)field(syl, 35, 3);
  op->rs = (int)field(syl, 29, 6);
  op->rd = op->rs;
  op->rs2 = (int)field(syl, 23, 6);
  op->offset = sfield(syl, 0, 24);
  op->loop_idx = (int)field(syl, 37, 1);
  op->loop_reg = (int)field(syl, 36, 1);
  op->loop_end = (int)field(syl, 16, 12);
  op->loop_count = (int)field(syl, 0, 16);
  op->csr = (int)field(syl, 0, 12);
  op->code = (int)field(syl, 0, 16);
  op->depth = (int)field(syl, 0, 3);

  switch (op->opcode) {
  case 0x01:
    return op->cond != 7 && !(op->cond == 0 && op->rs != 0);
  case 0x06:
  case 0x07:
    return csr_legal(op->csr, op->opcode == 0x07, supervisor);
  case 0x08:
  case 0x0c:
    return supervisor;
  case 0x02:
  case 0x03:
  case 0x04:
  case 0x05:
  case 0x09:
  case 0x0a:
  case 0x0b:
  case 0x0d:
    return 1;
  default:
    return 0;
  }
}

/* BUNDLE */
void decode_bundle(bundle_t *bundle)
{
  int seen[8] = {0};
  int supervisor = (nd_state.status & ST_SUPERVISOR) != 0;

  for (int i = 0; i < NUM_ASLOTS; i++)
    bundle->a[i].valid = 0;
  for (int i = 0; i < NUM_LSLOTS; i++)
    bundle->l[i].valid = 0;
  bundle->b.valid = 0;

  for (int i = 0; i < bundle->nsyl; i++) {
    uint64_t syl = bundle->syl[i];
    int slot = (int)field(syl, 44, 3);
    int legal;

    if (seen[slot]++) {
      bundle->illegal = 1;
      continue;
    }
    if (slot < NUM_ASLOTS)
      legal = decode_arith(syl, slot, &bundle->a[slot]);
    else if (slot == SLOT_B)
      legal = decode_branch(syl, &bundle->b, supervisor);
    else
      legal = decode_lsu(syl, slot, &bundle->l[lsu_index(slot)]);
    if (!legal)
      bundle->illegal = 1;
  }

  /* two updates of one pointer-file register, any two of the slots */
  int kind[NUM_LSLOTS], index[NUM_LSLOTS];
  for (int l = 0; l < NUM_LSLOTS; l++) {
    const lop_t *op = &bundle->l[l];
    kind[l] = -1;
    index[l] = -1;
    if (!op->valid)
      continue;
    if (op->ptr_update) {
      kind[l] = 0;
      index[l] = op->ptr;
    }
    if (op->opcode == 0x03 || op->opcode == 0x04) {
      kind[l] = op->kind;
      index[l] = op->index;
    }
  }
  for (int l = 0; l < NUM_LSLOTS; l++)
    for (int m = l + 1; m < NUM_LSLOTS; m++)
      if (kind[l] >= 0 && kind[l] == kind[m] && index[l] == index[m])
        bundle->illegal = 1;
}
