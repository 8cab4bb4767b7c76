#include <stddef.h>

#include "nd_model_int.h"

/* PAIR MATCHING */
void pairs_match(bundle_t *bundle)
{
  for (int i = 0; i < NUM_ASLOTS; i++) {
    aop_t *op = &bundle->a[i];
    if (!op->valid)
      continue;
    op->partner = -1;
    op->marked = (nd_state.faultvec >> (4 * i + op->opclass)) & 1;
  }

  for (int i = 0; i < NUM_ASLOTS; i++) {
    aop_t *orig = &bundle->a[i];
    if (!orig->valid || orig->mod != 0 || orig->reffu == i)
      continue;
    aop_t *dup = &bundle->a[orig->reffu];
    if (dup->valid && dup->mod == 1 && dup->opcode == orig->opcode &&
        dup->refreg == orig->refreg && dup->reffu == i) {
      orig->partner = dup->slot;
      dup->partner = i;
    }
  }

  for (int i = 0; i < NUM_ASLOTS; i++) {
    aop_t *op = &bundle->a[i];
    if (op->valid)
      op->split = op->partner >= 0 ? 0 : (op->mod ? 2 : 1);
  }
}

/* SCHEDULE CHECKS */
static int closes(const aop_t *op, const unchecked_t *bit)
{
  return op && op->split == 2 && op->refreg == bit->entry;
}

static int reg_hit(int idx, const aop_t *op)
{
  const unchecked_t *bit = &nd_state.unchecked_reg[idx];
  return bit->valid && bit->depth == nd_state.depth && !closes(op, bit);
}

static int acc_hit(int idx, const aop_t *op)
{
  const unchecked_t *bit = &nd_state.unchecked_acc[idx];
  return bit->valid && bit->depth == nd_state.depth && !closes(op, bit);
}

static void check_reg(exc_t *exc, int idx, const aop_t *op, int slot)
{
  if (reg_hit(idx, op))
    exc_raise(exc, CAUSE_SCHEDULE, 0, (uint32_t)idx, slot);
}

/* split duplicate of this bundle that closes entry, or NULL */
static const aop_t *closing_dup(const bundle_t *bundle, int entry)
{
  for (int j = 0; j < NUM_ASLOTS; j++) {
    const aop_t *other = &bundle->a[j];
    if (other->valid && other->split == 2 && other->refreg == entry)
      return other;
  }
  return NULL;
}

static int unchecked_any_depth(const bundle_t *bundle, const unchecked_t *bit)
{
  if (!bit->valid)
    return 0;
  return !(bit->depth == nd_state.depth && closing_dup(bundle, bit->entry));
}

static void check_aop(const bundle_t *bundle, const aop_t *op, exc_t *exc)
{
  int slot = op->slot;
  uint32_t entry_tval = 0x200u | (uint32_t)op->refreg;

  /* register and accumulator accesses */
  if (op->rd_src1)
    check_reg(exc, op->src1, op, slot);
  if (op->rd_src2)
    check_reg(exc, op->src2, op, slot);
  if (op->rd_src3)
    check_reg(exc, op->src3, op, slot);
  if (op->rd_acc && acc_hit(op->acc_src, op))
    exc_raise(exc, CAUSE_SCHEDULE, 0, 0x100u | (uint32_t)op->acc_src, slot);
  if (op->split != 1) {
    if (op->wr_reg)
      check_reg(exc, op->dst, op, slot);
    if (op->wr_acc && acc_hit(op->dst, op))
      exc_raise(exc, CAUSE_SCHEDULE, 0, 0x100u | (uint32_t)op->dst, slot);
  }

  /* partner slot */
  if (op->reffu == slot || op->reffu >= NUM_ASLOTS || (op->opclass == CLASS_FMA && op->reffu == 3))
    exc_raise(exc, CAUSE_SCHEDULE, 0, entry_tval, slot);

  /* TRF entry and the destination of a split original */
  const trf_entry_t *entry = &nd_state.trf[op->refreg];
  int reused = 0;
  for (int j = 0; j < slot; j++) {
    const aop_t *other = &bundle->a[j];
    if (other->valid && other->split == op->split && other->refreg == op->refreg)
      reused = 1;
  }
  if (op->split == 1) {
    const unchecked_t *bit = NULL;
    if (op->wr_acc)
      bit = &nd_state.unchecked_acc[op->dst];
    else if (op->dst != 0)
      bit = &nd_state.unchecked_reg[op->dst];
    int live = entry->valid && !(entry->depth == nd_state.depth && closing_dup(bundle, op->refreg));
    if (live || reused || (bit && unchecked_any_depth(bundle, bit)))
      exc_raise(exc, CAUSE_SCHEDULE, 0, entry_tval, slot);
  } else if (op->split == 2) {
    if (!entry->valid || reused || entry->depth != nd_state.depth ||
        entry->slot != op->reffu || entry->opclass != op->opclass)
      exc_raise(exc, CAUSE_SCHEDULE, 0, entry_tval, slot);
  }
}

void pairs_check(const bundle_t *bundle, exc_t *exc)
{
  for (int i = 0; i < NUM_ASLOTS; i++)
    if (bundle->a[i].valid)
      check_aop(bundle, &bundle->a[i], exc);

  for (int i = 0; i < NUM_LSLOTS; i++) {
    const lop_t *op = &bundle->l[i];
    if (!op->valid)
      continue;
    switch (op->opcode) {
    case 0x01:
    case 0x02:
      check_reg(exc, op->reg, NULL, op->slot);
      if (op->size == 3)
        check_reg(exc, op->reg + 1, NULL, op->slot);
      break;
    case 0x03:
    case 0x05:
      check_reg(exc, op->reg, NULL, op->slot);
      break;
    default:
      break;
    }
  }

  const bop_t *b = &bundle->b;
  if (b->valid) {
    switch (b->opcode) {
    case 0x01:
      if (b->cond != 0)
        check_reg(exc, b->rs, NULL, SLOT_B);
      break;
    case 0x02:
    case 0x07:
      check_reg(exc, b->rs, NULL, SLOT_B);
      break;
    case 0x03:
    case 0x06:
      check_reg(exc, b->rd, NULL, SLOT_B);
      break;
    case 0x04:
      check_reg(exc, b->rs2, NULL, SLOT_B);
      check_reg(exc, b->rd, NULL, SLOT_B);
      break;
    case 0x05:
      if (b->loop_reg)
        check_reg(exc, b->rs, NULL, SLOT_B);
      break;
    default:
      break;
    }
  }
}

/* COMPARE */
static int differs(const aop_t *a, uint64_t value, int flags, int corrupt)
{
  return a->corrupt || corrupt || a->value != value || a->flags != flags;
}

void pairs_compare(bundle_t *bundle, exc_t *exc)
{
  for (int i = 0; i < NUM_ASLOTS; i++) {
    aop_t *dup = &bundle->a[i];
    if (!dup->valid || dup->mod != 1)
      continue;

    if (dup->split == 0) {
      aop_t *orig = &bundle->a[dup->partner];
      int differ = differs(dup, orig->value, orig->flags, orig->corrupt);
      if (orig->marked && dup->marked)
        exc_raise(exc, CAUSE_MCHECK, MC_BOTH_MARKED, MC_BOTH_MARKED, i);
      else if (orig->marked)
        vote_marked_compare(orig->slot, orig->opclass, !differ);
      else if (dup->marked)
        vote_marked_compare(i, dup->opclass, !differ);
      else if (differ)
        vote_mismatch(orig->slot, orig->corrupt, orig->value, orig->flags, dup);
      continue;
    }

    const trf_entry_t *entry = &nd_state.trf[dup->refreg];
    if (!entry->valid || entry->depth != nd_state.depth || entry->slot != dup->reffu ||
        entry->opclass != dup->opclass)
      continue;
    int differ = differs(dup, entry->value, entry->flags, entry->corrupt);
    if (entry->fault && dup->marked)
      exc_raise(exc, CAUSE_MCHECK, MC_BOTH_MARKED, MC_BOTH_MARKED, i);
    else if (entry->fault)
      vote_marked_compare(entry->slot, entry->opclass, !differ);
    else if (dup->marked)
      vote_marked_compare(i, dup->opclass, !differ);
    else if (differ)
      vote_mismatch(entry->slot, entry->corrupt, entry->value, entry->flags, dup);
  }
}

/* COMMIT */
static void clear_tag(int entry, int depth)
{
  for (int r = 0; r < NUM_REGS; r++) {
    unchecked_t *bit = &nd_state.unchecked_reg[r];
    if (bit->valid && bit->entry == entry && bit->depth == depth)
      bit->valid = 0;
  }
  for (int a = 0; a < NUM_ACCS; a++) {
    unchecked_t *bit = &nd_state.unchecked_acc[a];
    if (bit->valid && bit->entry == entry && bit->depth == depth)
      bit->valid = 0;
  }
}

static void write_result(const aop_t *op, uint64_t value, int port)
{
  if (op->wr_acc) {
    int n = nd_record.nacc++;
    nd_state.acc[op->dst] = value & ACC_MASK;
    nd_state.acc_ecc[op->dst] = 0;
    nd_record.acc_port[n] = port;
    nd_record.acc_addr[n] = op->dst;
    nd_record.acc_data[n] = value & ACC_MASK;
  } else if (op->wr_reg && op->dst != 0) {
    nd_state.reg[op->dst] = (uint32_t)value;
    nd_state.reg_ecc[op->dst] = 0;
    record_reg(port, op->dst, (uint32_t)value);
  }
}

int pairs_commit_writes(bundle_t *bundle)
{
  int flags = 0;

  /* destination writes */
  for (int i = 0; i < NUM_ASLOTS; i++) {
    aop_t *op = &bundle->a[i];
    if (!op->valid)
      continue;

    if (op->split == 0) {
      aop_t *dup = op->mod ? op : &bundle->a[op->partner];
      aop_t *orig = op->mod ? &bundle->a[op->partner] : op;
      aop_t *writer = dup->marked ? orig : dup;
      if (writer == op) {
        write_result(writer, writer->value, i);
        flags |= writer->flags;
      }
    } else if (op->split == 2) {
      trf_entry_t *entry = &nd_state.trf[op->refreg];
      uint64_t value = op->marked ? entry->value : op->value;
      int value_flags = op->marked ? entry->flags : op->flags;
      write_result(op, value, i);
      flags |= value_flags;
      entry->valid = 0;
      clear_tag(op->refreg, nd_state.depth);
    }
  }
  return flags;
}

void pairs_commit_opens(bundle_t *bundle)
{
  for (int i = 0; i < NUM_ASLOTS; i++) {
    aop_t *op = &bundle->a[i];
    if (!op->valid || op->split != 1)
      continue;
    trf_entry_t *entry = &nd_state.trf[op->refreg];
    entry->valid = 1;
    entry->value = op->value;
    entry->flags = op->flags;
    entry->slot = i;
    entry->opclass = op->opclass;
    entry->fault = op->marked;
    entry->depth = nd_state.depth;
    entry->corrupt = op->corrupt;
    unchecked_t *bit = NULL;
    if (op->wr_acc)
      bit = &nd_state.unchecked_acc[op->dst];
    else if (op->dst != 0)
      bit = &nd_state.unchecked_reg[op->dst];
    if (bit) {
      bit->valid = 1;
      bit->depth = nd_state.depth;
      bit->entry = op->refreg;
    }
  }
}

/* TRAP DEPTH */
int pairs_open_after(const bundle_t *bundle)
{
  for (int e = 0; e < TRF_ENTRIES; e++) {
    int open = nd_state.trf[e].valid && nd_state.trf[e].depth == nd_state.depth &&
               !closing_dup(bundle, e);
    for (int i = 0; i < NUM_ASLOTS; i++)
      if (bundle->a[i].valid && bundle->a[i].split == 1 && bundle->a[i].refreg == e)
        open = 1;
    if (open)
      return e;
  }
  return -1;
}

/* Two writes of one register or accumulator make the bundle illegal. The
 * members of a same-bundle pair count as one write and a split original as
 * none. Writes to r0 are discarded and not counted. */
int pairs_double_write(const bundle_t *bundle)
{
  int reg_writes[NUM_REGS] = {0};
  int acc_writes[NUM_ACCS] = {0};

  for (int i = 0; i < NUM_ASLOTS; i++) {
    const aop_t *op = &bundle->a[i];
    if (!op->valid || op->split == 1 || (op->split == 0 && op->mod == 0))
      continue;
    if (op->wr_acc)
      acc_writes[op->dst]++;
    else if (op->wr_reg)
      reg_writes[op->dst]++;
  }
  for (int i = 0; i < NUM_LSLOTS; i++) {
    const lop_t *op = &bundle->l[i];
    if (!op->valid)
      continue;
    if (op->opcode == 0x01 || op->opcode == 0x05)
      reg_writes[op->reg]++;
    if (op->opcode == 0x01 && op->size == 3)
      reg_writes[op->reg + 1]++;
  }
  const bop_t *b = &bundle->b;
  if (b->valid && (b->opcode == 0x03 || b->opcode == 0x04 || b->opcode == 0x06))
    reg_writes[b->rd]++;

  for (int r = 1; r < NUM_REGS; r++)
    if (reg_writes[r] > 1)
      return 1;
  for (int a = 0; a < NUM_ACCS; a++)
    if (acc_writes[a] > 1)
      return 1;
  return 0;
}

void pairs_drop(int depth)
{
  for (int e = 0; e < TRF_ENTRIES; e++)
    if (nd_state.trf[e].valid && nd_state.trf[e].depth == depth) {
      nd_state.trf[e].valid = 0;
      clear_tag(e, depth);
    }
}
