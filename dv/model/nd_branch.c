#include "nd_model_int.h"

/* CSR ACCESS */
int csr_legal(int csr, int write, int supervisor)
{
  if (vote_csr(csr))
    return vote_csr_legal(csr, write, supervisor);
  if (csr >= CSR_IRQPRIO0 && csr <= CSR_IRQPRIO7)
    return supervisor;
  if (csr >= CSR_MPU_FIRST && csr <= CSR_MPU_LAST)
    return supervisor && ((csr & 3) != 3 || csr == CSR_MPUCTL);
  switch (csr) {
  case CSR_FLAGS:
  case CSR_FRM:
    return 1;
  case CSR_CYCLE:
  case CSR_CYCLEH:
  case CSR_RETIRED:
    return !write;
  case CSR_STATUS:
  case CSR_EPC:
  case CSR_CAUSE:
  case CSR_TVEC:
  case CSR_TVAL:
  case CSR_ESTATUS:
  case CSR_SCRATCH:
  case CSR_LS0:
  case CSR_LE0:
  case CSR_LC0:
  case CSR_LS1:
  case CSR_LE1:
  case CSR_LC1:
  case CSR_IRQEN0:
  case CSR_IRQEN1:
    return supervisor;
  case CSR_IRQPEND0:
  case CSR_IRQPEND1:
  case CSR_IRQACT0:
  case CSR_IRQACT1:
  case CSR_MCAUSE:
  case CSR_TRFOPEN:
  case CSR_BANKSTALL:
  case CSR_ECCCOUNT:
  case CSR_HARTID:
    return supervisor && !write;
  default:
    return 0;
  }
}

uint32_t status_read(void)
{
  const state_t *s = &nd_state;
  return s->status | ((uint32_t)s->depth << ST_DEPTH_LSB) | ((uint32_t)s->level << ST_LEVEL_LSB);
}

uint32_t csr_read(int csr)
{
  state_t *s = &nd_state;
  uint32_t open = 0;

  if (vote_csr(csr))
    return vote_csr_read(csr);
  if (csr >= CSR_IRQPRIO0 && csr <= CSR_IRQPRIO7) {
    int first = 8 * (csr - CSR_IRQPRIO0);
    for (int j = 0; j < 8; j++)
      open |= (uint32_t)s->irq_prio[first + j] << (4 * j);
    return open;
  }
  if (csr >= CSR_MPU_FIRST && csr <= CSR_MPU_LAST) {
    int region = (csr - CSR_MPU_FIRST) >> 2;
    switch (csr & 3) {
    case 0: return s->mpu_base[region];
    case 1: return s->mpu_limit[region];
    case 2: return s->mpu_cfg[region];
    default: return csr == CSR_MPUCTL ? s->mpu_ctl : 0;
    }
  }

  switch (csr) {
  case CSR_STATUS: return status_read();
  case CSR_EPC: return s->epc;
  case CSR_CAUSE: return s->cause;
  case CSR_TVEC: return s->tvec;
  case CSR_TVAL: return s->tval;
  case CSR_ESTATUS: return s->estatus;
  case CSR_MCAUSE: return s->mcause;
  case CSR_FLAGS: return s->flags;
  case CSR_SCRATCH: return s->scratch;
  case CSR_FRM: return s->frm;
  case CSR_LS0: return s->loop_start[0];
  case CSR_LE0: return s->loop_end[0];
  case CSR_LC0: return s->loop_count[0];
  case CSR_LS1: return s->loop_start[1];
  case CSR_LE1: return s->loop_end[1];
  case CSR_LC1: return s->loop_count[1];
  case CSR_TRFOPEN:
    for (int e = 0; e < TRF_ENTRIES; e++)
      if (s->trf[e].valid)
        open |= 1u << e;
    return open;
  case CSR_RETIRED: return (uint32_t)s->retired;
  case CSR_ECCCOUNT: return s->ecc_count;
  case CSR_IRQEN0: return (uint32_t)s->irq_enable;
  case CSR_IRQEN1: return (uint32_t)(s->irq_enable >> 32);
  case CSR_IRQACT0: return (uint32_t)s->irq_active;
  case CSR_IRQACT1: return (uint32_t)(s->irq_active >> 32);
  default: return 0;
  }
}

/* Field widths that the CSR table leaves open are kept as the customary
 * ones: an 8-bit CAUSE, 16-bit loop counts and the FLAGS bits it names. */
void csr_write(int csr, uint32_t value)
{
  state_t *s = &nd_state;

  if (vote_csr(csr)) {
    vote_csr_write(csr, value);
    return;
  }
  if (csr >= CSR_IRQPRIO0 && csr <= CSR_IRQPRIO7) {
    int first = 8 * (csr - CSR_IRQPRIO0);
    for (int j = 0; j < 8; j++)
      s->irq_prio[first + j] = (uint8_t)((value >> (4 * j)) & 7);
    return;
  }
  if (csr >= CSR_MPU_FIRST && csr <= CSR_MPU_LAST) {
    int region = (csr - CSR_MPU_FIRST) >> 2;
    switch (csr & 3) {
    case 0: s->mpu_base[region] = value & ~(MPU_GRANULE - 1); break;
    case 1: s->mpu_limit[region] = value & ~(MPU_GRANULE - 1); break;
    case 2: s->mpu_cfg[region] = value & MPU_CFG_MASK; break;
    default: s->mpu_ctl = value & 1; break;
    }
    return;
  }

  switch (csr) {
  case CSR_STATUS:
    s->status = value & (ST_SUPERVISOR | ST_IRQ_ENABLE);
    s->level = (int)((value >> ST_LEVEL_LSB) & 7);
    break;
  case CSR_EPC: s->epc = value & ~1u; break;
  case CSR_CAUSE: s->cause = value & 0xff; break;
  case CSR_TVEC: s->tvec = value & ~1u; break;
  case CSR_TVAL: s->tval = value; break;
  case CSR_ESTATUS: s->estatus = value & 0x773; break;
  case CSR_FLAGS: s->flags = value & 0xf9; break;
  case CSR_SCRATCH: s->scratch = value; break;
  case CSR_FRM: s->frm = value & 3; break;
  case CSR_LS0: s->loop_start[0] = value; break;
  case CSR_LE0: s->loop_end[0] = value; break;
  case CSR_LC0: s->loop_count[0] = value & 0xffff; break;
  case CSR_LS1: s->loop_start[1] = value; break;
  case CSR_LE1: s->loop_end[1] = value; break;
  case CSR_LC1: s->loop_count[1] = value & 0xffff; break;
  case CSR_IRQEN0: s->irq_enable = (s->irq_enable & ~0xffffffffull) | value; break;
  case CSR_IRQEN1:
    s->irq_enable = (s->irq_enable & 0xffffffffull) | ((uint64_t)value << 32);
    break;
  default: break;
  }
}

/* CHECK */
void branch_check(bundle_t *bundle, exc_t *exc)
{
  bop_t *b = &bundle->b;
  if (!b->valid)
    return;

  b->rs_value = nd_state.reg[b->opcode == 0x04 ? b->rs2 : b->rs];
  if (b->opcode == 0x06) {
    b->rs_value = csr_read(b->csr);
    if (b->csr == CSR_CYCLE || b->csr == CSR_CYCLEH || b->csr == CSR_BANKSTALL ||
        b->csr == CSR_IRQPEND0 || b->csr == CSR_IRQPEND1)
      nd_record.volatile_reg = b->rd ? b->rd : -1;
    else if (vote_csr(b->csr) && vote_csr_unknown(b->csr)) {
      nd_record.volatile_reg = b->rd ? b->rd : -1;
      nd_record.volatile_mask = vote_csr_unknown(b->csr);
    }
  }

  if (b->opcode == 0x08) {
    int entry = pairs_open_after(bundle);
    if (entry >= 0)
      exc_raise(exc, CAUSE_SCHEDULE, 0, 0x200u | (uint32_t)entry, SLOT_B);
  }
  if (b->opcode == 0x0b)
    exc_raise(exc, CAUSE_TRAP, 0, (uint32_t)b->code, SLOT_B);
}

static int condition(int cond, uint32_t value)
{
  int32_t v = (int32_t)value;
  switch (cond) {
  case 0: return 1;
  case 1: return v == 0;
  case 2: return v != 0;
  case 3: return v < 0;
  case 4: return v >= 0;
  case 5: return v > 0;
  case 6: return v <= 0;
  default: return 0;
  }
}

static void write_link(int rd, uint32_t value)
{
  if (rd == 0)
    return;
  nd_state.reg[rd] = value;
  nd_state.reg_ecc[rd] = 0;
  record_reg(PORT_B, rd, value);
}

/* HARDWARE LOOPS */
uint32_t loop_next(uint32_t pc, uint32_t next, int taken)
{
  for (int n = 1; n >= 0; n--) {
    if (nd_state.loop_count[n] == 0 || nd_state.loop_end[n] != pc)
      continue;
    if (nd_state.loop_count[n] > 1) {
      nd_state.loop_count[n]--;
      if (!taken)
        next = nd_state.loop_start[n];
      break;
    }
    nd_state.loop_count[n] = 0;
  }
  return next;
}

/* COMMIT */
uint32_t branch_commit(bundle_t *bundle)
{
  bop_t *b = &bundle->b;
  uint32_t pc = bundle->pc;
  uint32_t next = bundle->fallthrough;
  int taken = 0;

  if (b->valid) {
    switch (b->opcode) {
    case 0x01:
      taken = condition(b->cond, b->rs_value);
      next = taken ? pc + 2u * (uint32_t)b->offset : next;
      break;
    case 0x02:
      taken = 1;
      next = b->rs_value & ~1u;
      break;
    case 0x03:
      taken = 1;
      write_link(b->rd, bundle->fallthrough);
      next = pc + 2u * (uint32_t)b->offset;
      break;
    case 0x04:
      taken = 1;
      write_link(b->rd, bundle->fallthrough);
      next = b->rs_value & ~1u;
      break;
    case 0x06:
      write_link(b->rd, b->rs_value);
      break;
    case 0x07:
      csr_write(b->csr, b->rs_value);
      break;
    case 0x08:
      taken = 1;
      nd_state.status = nd_state.estatus & (ST_SUPERVISOR | ST_IRQ_ENABLE);
      irq_return();
      if (nd_state.depth > 0)
        nd_state.depth--;
      next = nd_state.epc & ~1u;
      break;
    case 0x0a:
      nd_state.halted = 1;
      break;
    default:
      break;
    }
  }

  next = loop_next(pc, next, taken);

  /* LOOP restarts fetch at its fall-through, even at the end of the other loop */
  if (b->valid && b->opcode == 0x05) {
    next = bundle->fallthrough;
    int n = b->loop_idx;
    uint32_t count = b->loop_reg ? (b->rs_value & 0xffff) : (uint32_t)b->loop_count;
    nd_state.loop_start[n] = bundle->fallthrough;
    nd_state.loop_end[n] = pc + 2u * (uint32_t)b->loop_end;
    nd_state.loop_count[n] = count ? count : 1;
  }
  return next;
}

/* INTERRUPTS */
/* The winner among the candidates in lines, if it is requested: enabled,
 * priority above zero and above the level, interrupts enabled. Otherwise -1. */
int irq_pick(uint64_t lines)
{
  const state_t *s = &nd_state;
  int best = -1;

  for (int n = 0; n < NUM_IRQS; n++) {
    if (!((lines & s->irq_enable) >> n & 1) || s->irq_prio[n] == 0)
      continue;
    if (best < 0 || s->irq_prio[n] > s->irq_prio[best])
      best = n;
  }
  if (best < 0 || !(s->status & ST_IRQ_ENABLE) || s->irq_prio[best] <= s->level)
    return -1;
  return best;
}

/* RTE: the level comes back from ESTATUS and every active source above it
 * is finished. */
void irq_return(void)
{
  state_t *s = &nd_state;

  s->level = (int)((s->estatus >> ST_LEVEL_LSB) & 7);
  for (int n = 0; n < NUM_IRQS; n++)
    if (s->irq_prio[n] > s->level)
      s->irq_active &= ~(1ull << n);
}
