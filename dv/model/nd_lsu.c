#include "nd_model_int.h"

/* SLOTS */
int lsu_index(int slot) { return slot == SLOT_L2 ? 2 : slot - SLOT_L0; }

int chk_slot(int l) { return l == NUM_LSLOTS - 1 ? 0 : l + 1; }

/* ADDRESS GENERATION */
static uint32_t wrap_circular(int ptr, uint32_t updated)
{
  uint32_t base = nd_state.ptr[2][ptr];
  uint32_t length = nd_state.ptr[3][ptr];
  if (updated >= base + length)
    return updated - length;
  if (updated < base)
    return updated + length;
  return updated;
}

static void address(lop_t *op)
{
  uint32_t p = nd_state.ptr[0][op->ptr];
  uint32_t m = nd_state.ptr[1][op->mod];
  uint32_t increment = 0;

  switch (op->amode) {
  case 0: op->addr = p + (uint32_t)op->offset; break;
  case 1: op->addr = p; increment = (uint32_t)op->offset; break;
  case 2: op->addr = p; increment = m; break;
  default: op->addr = p + m; break;
  }

  /* without a pointer update the upper half of a generator result repeats the address */
  op->new_ptr = op->ptr_update ? p + increment : op->addr;
  if (op->ptr_update && op->circ && nd_state.ptr[3][op->ptr] != 0)
    op->new_ptr = wrap_circular(op->ptr, op->new_ptr);
}

/* Both generators of the access run with their marks from D, and the access
 * takes the AGU's result unless the AGU is marked. */
static void generate(lop_t *op, uint32_t pc)
{
  int l = lsu_index(op->slot);
  int agu = 2 * l + GEN_AGU;
  int chk = 2 * chk_slot(l) + GEN_CHK;
  uint64_t used;

  address(op);
  op->generated = 1;
  op->gen_right = ((uint64_t)op->new_ptr << 32) | op->addr;
  op->gen_agu = gen_output(agu, pc, op->gen_right);
  op->gen_chk = gen_output(chk, pc, op->gen_right);
  op->agu_err = gen_marked(agu);
  op->chk_err = gen_marked(chk);
  op->diff = op->gen_agu != op->gen_chk;
  used = op->agu_err ? op->gen_chk : op->gen_agu;
  op->addr = (uint32_t)used;
  op->new_ptr = (uint32_t)(used >> 32);
}

/* POINTER ECC */
/* A syllable uses P[ptr], M[mod] in the post-modify and indexed modes, and
 * for a circular update L[ptr], and B[ptr] once L[ptr] is not zero. */
static int pointer_bad(const lop_t *op)
{
  int (*bad)[NUM_PTRS] = nd_state.ptr_ecc;
  if (op->opcode == 0x05)
    return bad[op->kind][op->index] != 0;
  if (op->opcode != 0x01 && op->opcode != 0x02)
    return 0;
  if (bad[0][op->ptr] || (op->amode >= 2 && bad[1][op->mod]))
    return 1;
  if (op->circ && op->ptr_update)
    return bad[3][op->ptr] || (nd_state.ptr[3][op->ptr] != 0 && bad[2][op->ptr]);
  return 0;
}

static int in_itcm(uint32_t addr) { return addr < ITCM_BYTES; }
static int in_dtcm(uint32_t addr) { return addr >= DTCM_BASE && addr - DTCM_BASE < DTCM_BYTES; }

static uint64_t extend(uint64_t raw, int size, int uns)
{
  if (size == 0)
    return uns ? (raw & 0xff) : (uint64_t)(uint32_t)(int32_t)(int8_t)raw;
  if (size == 1)
    return uns ? (raw & 0xffff) : (uint64_t)(uint32_t)(int32_t)(int16_t)raw;
  if (size == 2)
    return raw & 0xffffffffu;
  return raw;
}

/* PROTECTION */
/* user_bit is the user permission, the supervisor one sits four bits up. */
int mpu_allows(uint32_t addr, uint32_t user_bit)
{
  const state_t *s = &nd_state;
  int supervisor = (s->status & ST_SUPERVISOR) != 0;

  if (!s->mpu_ctl)
    return 1;
  for (int n = 0; n < MPU_REGIONS; n++) {
    if (!(s->mpu_cfg[n] & MPU_ENABLE) || addr < s->mpu_base[n] ||
        addr > (s->mpu_limit[n] | (MPU_GRANULE - 1)))
      continue;
    return (s->mpu_cfg[n] & (supervisor ? user_bit << 4 : user_bit)) != 0;
  }
  return supervisor;
}

/* EXECUTE */
void lsu_address(bundle_t *bundle, exc_t *exc)
{
  uint32_t pc = bundle->pc;
  int external = 0;

  for (int i = 0; i < NUM_LSLOTS; i++) {
    lop_t *op = &bundle->l[i];
    if (!op->valid)
      continue;
    if (pointer_bad(op))
      exc_raise(exc, CAUSE_MCHECK, MC_PTR_ECC, MC_PTR_ECC, EARLY(op->slot));

    switch (op->opcode) {
    case 0x01:
    case 0x02: {
      int bytes = 1 << op->size;
      generate(op, pc);
      if (op->addr & (uint32_t)(bytes - 1)) {
        exc_raise(exc, CAUSE_MISALIGNED, 0, op->addr, op->slot);
        break;
      }
      if (in_itcm(op->addr) ||
          !mpu_allows(op->addr, op->opcode == 0x01 ? MPU_USER_READ : MPU_USER_WRITE)) {
        exc_raise(exc, CAUSE_ACCESS, 0, op->addr, op->slot);
        break;
      }
      op->ext = !in_dtcm(op->addr);
      external += op->ext;

      if (op->opcode == 0x01) {
        uint64_t raw = 0;
        mem_read_bytes(op->addr, bytes, &raw);
        op->data = extend(raw, op->size, op->uns);
        if (!op->ext)
          op->ecc = mem_ecc_read(op->addr, bytes);
        if (op->ecc >= 2)
          exc_raise(exc, CAUSE_MCHECK, MC_LOAD_ECC, MC_LOAD_ECC, EARLY(op->slot));
      } else {
        op->data = nd_state.reg[op->reg];
        if (op->size == 3)
          op->data |= (uint64_t)nd_state.reg[op->reg + 1] << 32;
      }
      break;
    }
    case 0x03:
      op->data = nd_state.reg[op->reg];
      break;
    case 0x04:
      op->data = op->imm32;
      break;
    case 0x05:
      op->data = nd_state.ptr[op->kind][op->index];
      break;
    default:
      break;
    }
  }

  /* one external access per bundle */
  if (external > 1) {
    for (int i = 0; i < NUM_LSLOTS; i++)
      if (bundle->l[i].ext)
        exc_raise(exc, CAUSE_ACCESS, 0, bundle->l[i].addr, bundle->l[i].slot);
  } else {
    for (int i = 0; i < NUM_LSLOTS; i++) {
      lop_t *op = &bundle->l[i];
      if (op->valid && op->ext && mem_ext_response(op->addr) != ND_RESP_OKAY)
        exc_raise(exc, CAUSE_BUS, 0, op->addr, op->slot);
    }
  }
}

/* COMMIT */
static void record_ptr(int port, int kind, int index, uint32_t value)
{
  int n = nd_record.nptr++;
  nd_state.ptr[kind][index] = value;
  nd_state.ptr_ecc[kind][index] = 0;
  nd_record.ptr_port[n] = port;
  nd_record.ptr_kind[n] = kind;
  nd_record.ptr_idx[n] = index;
  nd_record.ptr_data[n] = value;
}

static void write_reg(int port, int idx, uint32_t value)
{
  if (idx == 0)
    return;
  nd_state.reg[idx] = value;
  nd_state.reg_ecc[idx] = 0;
  record_reg(port, idx, value);
}

void lsu_commit(bundle_t *bundle)
{
  /* register writes */
  for (int i = 0; i < NUM_LSLOTS; i++) {
    lop_t *op = &bundle->l[i];
    int port = NUM_ASLOTS + 2 * i;
    if (!op->valid)
      continue;
    if (op->opcode == 0x01) {
      if (op->ecc == 1) {
        nd_state.ecc_count++;
        mem_ecc_clear(op->addr, 1 << op->size);
      }
      write_reg(port, op->reg, (uint32_t)op->data);
      if (op->size == 3)
        write_reg(port + 1, op->reg + 1, (uint32_t)(op->data >> 32));
    } else if (op->opcode == 0x05) {
      write_reg(port, op->reg, (uint32_t)op->data);
    }
  }

  /* pointer file */
  for (int i = 0; i < NUM_LSLOTS; i++) {
    lop_t *op = &bundle->l[i];
    if (!op->valid)
      continue;
    if ((op->opcode == 0x01 || op->opcode == 0x02) && op->ptr_update)
      record_ptr(i, 0, op->ptr, op->new_ptr);
    else if (op->opcode == 0x03 || op->opcode == 0x04)
      record_ptr(i, op->kind, op->index, (uint32_t)op->data);
  }

  /* stores in slot order, so the highest slot wins on a shared byte */
  for (int i = 0; i < NUM_LSLOTS; i++) {
    lop_t *op = &bundle->l[i];
    if (!op->valid || op->opcode != 0x02)
      continue;
    int bytes = 1 << op->size;
    int lane = (int)(op->addr & 7);
    int n = nd_record.nstore++;
    uint64_t mask = bytes == 8 ? ~0ull : ((1ull << (8 * bytes)) - 1);
    mem_write_bytes(op->addr, bytes, op->data);
    nd_record.store_port[n] = i;
    nd_record.store_addr[n] = op->addr & ~7u;
    nd_record.store_data[n] = (op->data & mask) << (8 * lane);
    nd_record.store_strb[n] = ((1u << bytes) - 1) << lane;
  }
}
