#include <stdlib.h>
#include <string.h>

#include "nd_model_int.h"

state_t nd_state;
record_t nd_record;

/* MEMORY */
#define PAGE_BITS 12
#define NUM_PAGES (1u << (32 - PAGE_BITS))
#define MAX_ERROR_RANGES 16

static uint8_t itcm[ITCM_BYTES];
static uint8_t dtcm[DTCM_BYTES];
static uint8_t *ext_pages[NUM_PAGES];
static uint8_t itcm_ecc[ITCM_BYTES / 4];
static uint8_t dtcm_ecc[DTCM_BYTES / 4];

static struct {
  uint32_t base, limit;
  int resp;
} error_ranges[MAX_ERROR_RANGES];
static int num_error_ranges;

/* FAULT INJECTION */
#define MAX_CORRUPT 16
static struct {
  int armed;
  uint32_t pc;
  int slot;
} corrupt_once[MAX_CORRUPT]; /* several per slot, each for one bundle */
static uint32_t corrupt_ops;   /* one bit per slot and operator class */
static uint32_t corrupt_units; /* one bit per slot and unit: ALU, shifter, lane 0, lane 1 */
static int fma_flags_mask[NUM_ASLOTS]; /* FMA flag bits held at fma_flags_value */
static int fma_flags_value[NUM_ASLOTS];
static struct {
  int armed;
  uint32_t pc;
  int mcause;
} expected_mcheck;

/* INTERRUPT TAKEN BY THE CORE */
static struct {
  int armed;
  int source;
  int skip; /* steps to run before the one that takes it */
} irq_taken;

static uint8_t *byte_ptr(uint32_t addr, int allocate)
{
  if (addr < ITCM_BYTES)
    return &itcm[addr];
  if (addr >= DTCM_BASE && addr - DTCM_BASE < DTCM_BYTES)
    return &dtcm[addr - DTCM_BASE];
  uint8_t **page = &ext_pages[addr >> PAGE_BITS];
  if (!*page) {
    if (!allocate)
      return NULL;
    *page = (uint8_t *)calloc(1u << PAGE_BITS, 1);
  }
  return &(*page)[addr & ((1u << PAGE_BITS) - 1)];
}

static uint8_t *ecc_ptr(uint32_t addr)
{
  if (addr < ITCM_BYTES)
    return &itcm_ecc[addr >> 2];
  if (addr >= DTCM_BASE && addr - DTCM_BASE < DTCM_BYTES)
    return &dtcm_ecc[(addr - DTCM_BASE) >> 2];
  return NULL;
}

int mem_read_bytes(uint32_t addr, int size, uint64_t *data)
{
  uint64_t v = 0;
  for (int i = 0; i < size; i++) {
    uint8_t *p = byte_ptr(addr + (uint32_t)i, 0);
    v |= (uint64_t)(p ? *p : 0) << (8 * i);
  }
  *data = v;
  return 0;
}

void mem_write_bytes(uint32_t addr, int size, uint64_t data)
{
  /* the read-modify-write of a narrow store stops at an uncorrectable word */
  if (size < 4) {
    uint8_t *ecc = ecc_ptr(addr & ~3u);
    if (ecc && *ecc >= 2)
      return;
  }

  for (int i = 0; i < size; i++)
    *byte_ptr(addr + (uint32_t)i, 1) = (uint8_t)(data >> (8 * i));

  /* a whole 32-bit word rewrites its check bits, a narrower store corrects them */
  for (uint32_t word = addr & ~3u; word < addr + (uint32_t)size; word += 4) {
    uint8_t *ecc = ecc_ptr(word);
    if (!ecc || !*ecc)
      continue;
    if (size >= 4)
      *ecc = 0;
    else if (*ecc == 1) {
      *ecc = 0;
      nd_state.ecc_count++;
    }
  }
}

int mem_ecc_read(uint32_t addr, int size)
{
  int worst = 0;
  for (uint32_t word = addr & ~3u; word < addr + (uint32_t)size; word += 4) {
    uint8_t *ecc = ecc_ptr(word);
    if (ecc && *ecc > worst)
      worst = *ecc;
  }
  return worst;
}

void mem_ecc_clear(uint32_t addr, int size)
{
  for (uint32_t word = addr & ~3u; word < addr + (uint32_t)size; word += 4) {
    uint8_t *ecc = ecc_ptr(word);
    if (ecc && *ecc == 1)
      *ecc = 0;
  }
}

int mem_ext_response(uint32_t addr)
{
  for (int i = 0; i < num_error_ranges; i++)
    if (addr >= error_ranges[i].base && addr <= error_ranges[i].limit)
      return error_ranges[i].resp;
  return ND_RESP_OKAY;
}

/* HELPERS */
int cause_rank(int cause)
{
  switch (cause) {
  case CAUSE_MCHECK: return 0;
  case CAUSE_FETCH: return 1;
  case CAUSE_ILLEGAL: return 2;
  case CAUSE_SCHEDULE: return 3;
  case CAUSE_MISALIGNED: return 4;
  case CAUSE_ACCESS: return 5;
  case CAUSE_BUS: return 6;
  case CAUSE_TRAP: return 7;
  default: return 8;
  }
}

void exc_raise(exc_t *exc, int cause, int mcause, uint32_t tval, int slot)
{
  if (exc->cause != CAUSE_NONE) {
    int old_rank = cause_rank(exc->cause);
    int new_rank = cause_rank(cause);
    if (new_rank > old_rank || (new_rank == old_rank && slot >= exc->slot))
      return;
  }
  exc->cause = cause;
  exc->mcause = mcause;
  exc->tval = tval;
  exc->slot = slot;
}

void record_reg(int port, int addr, uint32_t data)
{
  int n = nd_record.nreg++;
  nd_record.reg_port[n] = port;
  nd_record.reg_addr[n] = addr;
  nd_record.reg_data[n] = data;
}

/* FETCH */
static void fetch(bundle_t *bundle, exc_t *exc)
{
  uint32_t pc = bundle->pc;
  int ecc = 0;

  bundle->nsyl = 0;
  bundle->illegal = 0;
  for (int i = 0; i < MAX_SYL; i++) {
    uint32_t addr = pc + 6u * (uint32_t)i;
    uint64_t syl;
    if ((pc & 1) || addr + 6 > ITCM_BYTES) {
      exc_raise(exc, CAUSE_FETCH, 0, pc, 0);
      return;
    }
    mem_read_bytes(addr, 6, &syl);
    int word_ecc = mem_ecc_read(addr, 6);
    ecc = word_ecc > ecc ? word_ecc : ecc;
    bundle->syl[bundle->nsyl++] = syl;
    if ((syl >> 47) & 1)
      break;
    if (i == MAX_SYL - 1)
      bundle->illegal = 1;
  }
  bundle->fallthrough = pc + 6u * (uint32_t)bundle->nsyl;

  /* every ITCM line that holds bytes of the bundle needs execute permission */
  for (uint32_t line = pc & ~(MPU_GRANULE - 1); line < bundle->fallthrough; line += MPU_GRANULE)
    if (!mpu_allows(line, MPU_USER_EXEC))
      exc_raise(exc, CAUSE_FETCH, 0, pc, 0);

  if (ecc >= 2)
    exc_raise(exc, CAUSE_MCHECK, MC_FETCH_ECC, MC_FETCH_ECC, EARLY(0));
  else if (ecc == 1) {
    for (int i = 0; i < bundle->nsyl; i++) {
      uint32_t addr = pc + 6u * (uint32_t)i;
      if (mem_ecc_read(addr, 6) == 1) {
        mem_ecc_clear(addr, 6);
        nd_state.ecc_count++;
      }
    }
  }
}

/* TRAP ENTRY */
static void take_trap(const bundle_t *bundle, exc_t *exc)
{
  state_t *s = &nd_state;
  uint32_t epc = bundle->pc;

  if (s->depth == MAX_DEPTH) {
    exc->cause = CAUSE_MCHECK;
    exc->mcause = MC_DEPTH;
    exc->tval = MC_DEPTH;
  }

  /* TRAP advances like a committed bundle, its loop decrement included */
  if (exc->cause == CAUSE_TRAP)
    epc = loop_next(bundle->pc, bundle->fallthrough, 0);
  s->estatus = status_read();
  s->epc = epc;
  s->cause = (uint32_t)exc->cause;
  s->tval = exc->tval;
  if (exc->cause == CAUSE_MCHECK) {
    s->mcause = (uint32_t)exc->mcause;
    s->machine_check = 1;
  }
  if (exc->cause == CAUSE_INTERRUPT) {
    int source = (int)exc->tval;
    s->level = s->irq_prio[source];
    s->irq_active |= 1ull << source;
  }
  s->status = ST_SUPERVISOR;
  if (s->depth < MAX_DEPTH)
    s->depth++;
  s->pc = s->tvec;

  nd_record.trap = 1;
  nd_record.cause = exc->cause;
  nd_record.mcause = exc->cause == CAUSE_MCHECK ? exc->mcause : 0;
  nd_record.epc = epc;
  nd_record.tval = exc->tval;
}

/* REGISTER ECC */
/* A single-bit error is corrected on the read and the corrected word is
 * written back, so it counts once, in the first bundle that reads the word,
 * and later reads find no error. Several words corrected in one bundle count
 * one each. A bundle that traps after its operands were read counts its
 * corrections too, and a CSRR in the reading bundle already sees them. */
typedef struct {
  uint64_t regs; /* words with a single-bit error that the bundle reads */
  uint32_t accs;
} ecc_reads_t;

static int reg_read_ecc(int idx, ecc_reads_t *reads)
{
  int bits = idx ? nd_state.reg_ecc[idx] : 0;
  if (bits == 1)
    reads->regs |= 1ull << idx;
  return bits >= 2;
}

static void check_reg_ecc(const bundle_t *bundle, exc_t *exc, ecc_reads_t *reads)
{
  for (int i = 0; i < NUM_ASLOTS; i++) {
    const aop_t *op = &bundle->a[i];
    if (!op->valid)
      continue;
    int bad = 0;
    bad |= op->rd_src1 && reg_read_ecc(op->src1, reads);
    bad |= op->rd_src2 && reg_read_ecc(op->src2, reads);
    bad |= op->rd_src3 && reg_read_ecc(op->src3, reads);
    if (bad)
      exc_raise(exc, CAUSE_MCHECK, MC_REG_ECC, MC_REG_ECC, EARLY(i));
    if (op->rd_acc) {
      int bits = nd_state.acc_ecc[op->acc_src];
      if (bits == 1)
        reads->accs |= 1u << op->acc_src;
      if (bits >= 2)
        exc_raise(exc, CAUSE_MCHECK, MC_ACC_ECC, MC_ACC_ECC, EARLY(i));
    }
  }
  for (int i = 0; i < NUM_LSLOTS; i++) {
    const lop_t *op = &bundle->l[i];
    if (!op->valid || (op->opcode != 0x02 && op->opcode != 0x03))
      continue;
    int bad = reg_read_ecc(op->reg, reads);
    if (op->opcode == 0x02 && op->size == 3)
      bad |= reg_read_ecc(op->reg + 1, reads);
    if (bad)
      exc_raise(exc, CAUSE_MCHECK, MC_REG_ECC, MC_REG_ECC, EARLY(op->slot));
  }
  const bop_t *b = &bundle->b;
  if (b->valid) {
    int rs = -1;
    if ((b->opcode == 0x01 && b->cond != 0) || b->opcode == 0x02 || b->opcode == 0x07 ||
        (b->opcode == 0x05 && b->loop_reg))
      rs = b->rs;
    else if (b->opcode == 0x04)
      rs = b->rs2;
    if (rs >= 0 && reg_read_ecc(rs, reads))
      exc_raise(exc, CAUSE_MCHECK, MC_REG_ECC, MC_REG_ECC, EARLY(SLOT_B));
  }
}

static void ecc_write_back(const ecc_reads_t *reads)
{
  for (int i = 0; i < NUM_REGS; i++) {
    if ((reads->regs >> i) & 1) {
      nd_state.reg_ecc[i] = 0;
      nd_state.ecc_count++;
    }
  }
  for (int i = 0; i < NUM_ACCS; i++) {
    if ((reads->accs >> i) & 1) {
      nd_state.acc_ecc[i] = 0;
      nd_state.ecc_count++;
    }
  }
}

/* STUCK OPERATORS */
/* MUL and MAC use lane 0 only, the other multiplying opcodes both lanes,
 * and ACCW, ACCR, ACCRH and EXTR neither. */
static int uses_lane(int opcode, int lane)
{
  if (opcode == 0x39 || opcode == 0x3a || opcode == 0x3b || opcode == 0x3c)
    return 0;
  return lane == 0 || (opcode != 0x30 && opcode != 0x33);
}

/* A stuck lane is wrong only when the syllable's result or flag changes,
 * which saturation and rounding can hide. A lane without a known value
 * always counts as wrong. */
static int lanes_bad(int slot, const aop_t *op, uint32_t units)
{
  int lanes = 0;
  int64_t stuck[2] = {0, 0};
  int flags;

  for (int lane = 0; lane < 2; lane++) {
    if (!((units >> (2 + lane)) & 1) || !uses_lane(op->opcode, lane))
      continue;
    if (!vote_stuck_lane(slot, lane, &stuck[lane]))
      return 1;
    lanes |= 1 << lane;
  }
  if (!lanes)
    return 0;
  return arith_mac_stuck(op, lanes, stuck, &flags) != op->value || flags != op->flags;
}

static int operator_bad(int slot, const aop_t *op)
{
  uint32_t units = corrupt_units >> (4 * slot);
  int bad = (corrupt_ops >> (4 * slot + op->opclass)) & 1;
  if (op->opclass == CLASS_ALU)
    bad |= units & 1;
  else if (op->opclass == CLASS_SHF)
    bad |= (units >> 1) & 1;
  else if (op->opclass == CLASS_MAC && !bad)
    bad = lanes_bad(slot, op, units);
  else if (op->opclass == CLASS_FMA)
    bad |= ((op->flags ^ fma_flags_value[slot]) & fma_flags_mask[slot]) != 0;
  return bad && !vote_stuck_harmless(op, slot);
}

/* STEP */
/* An unmarked generator mismatch of a decoded bundle, found without side
 * effects. Such a bundle drops its watchpoint matches. */
static int gen_probe(const bundle_t *bundle, const exc_t *exc)
{
  bundle_t copy = *bundle;
  exc_t scratch;
  int mismatch = 0;

  if (bundle->illegal || (exc->cause != CAUSE_NONE && exc->cause != CAUSE_MCHECK))
    return 0;
  memset(&scratch, 0, sizeof(scratch));
  lsu_address(&copy, &scratch);
  for (int l = 0; l < NUM_LSLOTS; l++) {
    const lop_t *op = &copy.l[l];
    if (op->valid && op->generated && op->diff && !op->agu_err && !op->chk_err)
      mismatch = 1;
  }
  return mismatch;
}

/* Fetches, decodes and executes the bundle at pc up to C. Returns the
 * accesses with an unmarked generator mismatch, or -1 when a debug halt is
 * due before the bundle. */
static int attempt(bundle_t *bundle, exc_t *exc, ecc_reads_t *ecc_reads, int first, int debug)
{
  int mismatch = 0;

  memset(exc, 0, sizeof(*exc));
  memset(bundle, 0, sizeof(*bundle));
  bundle->pc = nd_state.pc;
  vote_begin();

  fetch(bundle, exc);
  if (exc->cause == CAUSE_NONE) {
    int was_illegal = bundle->illegal;
    decode_bundle(bundle);
    bundle->illegal |= was_illegal;
    if (!bundle->illegal) {
      pairs_match(bundle);
      bundle->illegal = pairs_double_write(bundle);
    }
    if (bundle->illegal)
      exc_raise(exc, CAUSE_ILLEGAL, 0, (uint32_t)bundle->syl[0], 0);
  }

  /* A debug halt before the bundle ranks above every cause of it. The
   * replay of a voted bundle can still halt on a watchpoint. */
  if (debug && debug_before(bundle, exc->cause != CAUSE_FETCH && !(first && gen_probe(bundle, exc))) >= 0)
    return -1;

  if ((exc->cause == CAUSE_NONE || exc->cause == CAUSE_MCHECK) && !bundle->illegal) {
    for (int i = 0; i < NUM_ASLOTS; i++) {
      aop_t *op = &bundle->a[i];
      if (!op->valid)
        continue;
      arith_execute(op, &nd_state);
      op->corrupt = operator_bad(i, op);
      for (int n = 0; n < MAX_CORRUPT; n++)
        if (corrupt_once[n].armed && corrupt_once[n].slot == i && corrupt_once[n].pc == bundle->pc) {
          op->corrupt = 1;
          corrupt_once[n].armed = 0;
          break;
        }
    }
    check_reg_ecc(bundle, exc, ecc_reads);
    pairs_check(bundle, exc);
    lsu_address(bundle, exc);
    branch_check(bundle, exc);
    pairs_compare(bundle, exc);
    mismatch = gen_check(bundle, exc);
  }
  return mismatch;
}

/* An interrupt loses only to a machine check of the bundle itself, and the
 * bundle then runs again after RTE. */
static int trap_out(const bundle_t *bundle, exc_t *exc, int interrupt)
{
  if (interrupt && exc->cause != CAUSE_MCHECK) {
    exc->cause = CAUSE_INTERRUPT;
    exc->mcause = 0;
    exc->tval = (uint32_t)irq_taken.source;
  }
  if (exc->cause == CAUSE_NONE)
    return 0;
  take_trap(bundle, exc);
  debug_after(ND_STEP_TRAP, 0);
  return 1;
}

/* A bundle with an unmarked generator mismatch drops its own exceptions and
 * never commits from that attempt. Its arithmetic pairs are voted with it,
 * after the generators because their thirds return later, and after the
 * votes it runs again with the new marks. A failing arithmetic pair gives
 * the MCAUSE. */
#define MAX_ATTEMPTS 8

int nd_model_step(void)
{
  bundle_t bundle;
  exc_t exc;
  ecc_reads_t ecc_reads = {0, 0};
  int interrupt = 0;
  int mismatch;

  if (nd_state.halted)
    return ND_STEP_IDLE;

  memset(&nd_record, 0, sizeof(nd_record));
  nd_record.volatile_reg = -1;
  nd_record.pc = nd_state.pc;
  int records = vote_records();

  for (int n = 0;; n++) {
    mismatch = attempt(&bundle, &exc, &ecc_reads, n == 0, 1);
    if (mismatch < 0)
      return ND_STEP_DEBUG;
    if (n == 0)
      interrupt = irq_taken.armed && irq_taken.skip-- == 0;
    if (!mismatch || n == MAX_ATTEMPTS - 1)
      break;

    memset(&exc, 0, sizeof(exc));
    ecc_write_back(&ecc_reads);
    memset(&ecc_reads, 0, sizeof(ecc_reads));
    int gen_mcause = gen_vote(&bundle, mismatch);
    int mcause = vote_run(&bundle, 0, operator_bad);
    gen_attempt_done(bundle.pc);
    if (!mcause)
      mcause = gen_mcause;
    if (mcause)
      exc_raise(&exc, CAUSE_MCHECK, mcause, (uint32_t)mcause, -16);
    if (trap_out(&bundle, &exc, interrupt)) {
      if (interrupt)
        irq_taken.armed = 0;
      return ND_STEP_TRAP;
    }
  }
  gen_attempt_done(bundle.pc);

  if (expected_mcheck.armed && expected_mcheck.pc == bundle.pc) {
    expected_mcheck.armed = 0;
    exc_raise(&exc, CAUSE_MCHECK, expected_mcheck.mcause, (uint32_t)expected_mcheck.mcause, -16);
  }

  ecc_write_back(&ecc_reads);
  /* A bus error comes after the vote, because the access waits for it. */
  if (!bundle.illegal) {
    int mcause = vote_run(&bundle, exc.cause != CAUSE_NONE && exc.cause != CAUSE_BUS, operator_bad);
    if (mcause)
      exc_raise(&exc, CAUSE_MCHECK, mcause, (uint32_t)mcause, -16);
  }

  if (interrupt)
    irq_taken.armed = 0;
  if (trap_out(&bundle, &exc, interrupt))
    return ND_STEP_TRAP;

  /* commit */
  vote_commit();
  int flags = pairs_commit_writes(&bundle);
  if (bundle.b.valid && bundle.b.opcode == 0x0c)
    pairs_drop(bundle.b.depth);
  pairs_commit_opens(&bundle);
  lsu_commit(&bundle);
  uint32_t next = branch_commit(&bundle);
  nd_state.flags |= (uint32_t)flags & 0xf9;
  nd_state.retired++;
  nd_state.pc = next;
  if (nd_state.halted) {
    nd_record.halt = 1;
    debug_after(ND_STEP_HALT, 0);
    return ND_STEP_HALT;
  }
  debug_after(ND_STEP_COMMIT, vote_records() != records);
  return ND_STEP_COMMIT;
}

/* VOTES BEFORE A HALT */
/* The core halted at the boundary before the replay of a voted bundle. The
 * votes of the model's next bundle are made without a commit, and the
 * number of records they wrote is returned. */
int nd_model_vote_before_halt(void)
{
  bundle_t bundle;
  exc_t exc;
  ecc_reads_t ecc_reads = {0, 0};
  int records = vote_records();

  if (nd_state.halted)
    return 0;
  memset(&exc, 0, sizeof(exc));
  memset(&bundle, 0, sizeof(bundle));
  bundle.pc = nd_state.pc;
  fetch(&bundle, &exc);
  if (exc.cause != CAUSE_NONE)
    return 0;
  decode_bundle(&bundle);
  if (bundle.illegal || !gen_probe(&bundle, &exc))
    return 0;

  int mismatch = attempt(&bundle, &exc, &ecc_reads, 0, 0);
  if (mismatch > 0) {
    ecc_write_back(&ecc_reads);
    gen_vote(&bundle, mismatch);
    gen_replay_dropped();
    vote_run(&bundle, 0, operator_bad);
    gen_attempt_done(bundle.pc);
    debug_voted();
  }
  return vote_records() - records;
}

/* RESET AND MEMORY ACCESS */
void nd_model_reset(void)
{
  memset(&nd_state, 0, sizeof(nd_state));
  memset(&nd_record, 0, sizeof(nd_record));
  nd_state.status = ST_SUPERVISOR;
  nd_record.volatile_reg = -1;
  memset(corrupt_once, 0, sizeof(corrupt_once));
  corrupt_ops = 0;
  corrupt_units = 0;
  memset(fma_flags_mask, 0, sizeof(fma_flags_mask));
  expected_mcheck.armed = 0;
  gen_reset();
  vote_reset();
  irq_taken.armed = 0;
  debug_reset();
}

/* The core soft reset keeps the memories and the injected faults. */
void model_soft_reset(void)
{
  memset(&nd_record, 0, sizeof(nd_record));
  nd_record.volatile_reg = -1;
  irq_taken.armed = 0;
}

void nd_model_mem_write(unsigned int addr, long long data, unsigned int strb)
{
  addr &= ~7u;
  for (int i = 0; i < 8; i++)
    if ((strb >> i) & 1)
      *byte_ptr(addr + (uint32_t)i, 1) = (uint8_t)((uint64_t)data >> (8 * i));
  for (int w = 0; w < 2; w++) {
    uint8_t *ecc = ecc_ptr(addr + 4u * (uint32_t)w);
    if (ecc && ((strb >> (4 * w)) & 0xf) == 0xf)
      *ecc = 0;
  }
}

long long nd_model_mem_read(unsigned int addr)
{
  uint64_t v;
  mem_read_bytes(addr & ~7u, 8, &v);
  return (long long)v;
}

void nd_model_ext_error(unsigned int base, unsigned int limit, int resp)
{
  if (resp == ND_RESP_OKAY) {
    num_error_ranges = 0;
    return;
  }
  if (num_error_ranges < MAX_ERROR_RANGES) {
    error_ranges[num_error_ranges].base = base;
    error_ranges[num_error_ranges].limit = limit;
    error_ranges[num_error_ranges].resp = resp;
    num_error_ranges++;
  }
}

void nd_model_ecc_error(unsigned int addr, int nbits)
{
  uint8_t *ecc = ecc_ptr(addr);
  if (ecc)
    *ecc = (uint8_t)(nbits > 2 ? 2 : nbits);
}

void nd_model_reg_ecc_error(int idx, int nbits)
{
  int bits = nbits > 2 ? 2 : nbits;
  if (idx > 0 && idx < NUM_REGS)
    nd_state.reg_ecc[idx] = bits;
  else if (idx >= 0x100 && idx < 0x100 + NUM_ACCS)
    nd_state.acc_ecc[idx - 0x100] = bits;
}

int nd_model_get_reg_ecc(int idx)
{
  if (idx > 0 && idx < NUM_REGS)
    return nd_state.reg_ecc[idx];
  if (idx >= 0x100 && idx < 0x100 + NUM_ACCS)
    return nd_state.acc_ecc[idx - 0x100];
  return 0;
}

/* The pointer scrubber rewrites a word with a single-bit error within a few
 * cycles of the error, whether or not a syllable reads it, and counts it
 * then. The model counts it at once, so a test reads ECCCOUNT some bundles
 * after the injection. An uncorrectable word stays until it is written. */
void nd_model_ptr_ecc_error(int idx, int nbits)
{
  if (idx < 0 || idx >= 4 * NUM_PTRS)
    return;
  if (nbits == 1)
    nd_state.ecc_count++;
  else
    nd_state.ptr_ecc[idx / NUM_PTRS][idx % NUM_PTRS] = 2;
}

int nd_model_get_ptr_ecc(int idx)
{
  if (idx < 0 || idx >= 4 * NUM_PTRS)
    return 0;
  return nd_state.ptr_ecc[idx / NUM_PTRS][idx % NUM_PTRS];
}

/* EXECUTION STATE */
int nd_model_halted(void) { return nd_state.halted; }
unsigned int nd_model_next_pc(void) { return nd_state.pc; }
int nd_model_machine_check(void) { return nd_state.machine_check; }

/* RECORD GETTERS */
unsigned int nd_model_pc(void) { return nd_record.pc; }

int nd_model_reg_wr_count(void) { return nd_record.nreg; }
int nd_model_reg_wr_port(int i) { return nd_record.reg_port[i]; }
int nd_model_reg_wr_addr(int i) { return nd_record.reg_addr[i]; }
unsigned int nd_model_reg_wr_data(int i) { return nd_record.reg_data[i]; }

int nd_model_acc_wr_count(void) { return nd_record.nacc; }
int nd_model_acc_wr_port(int i) { return nd_record.acc_port[i]; }
int nd_model_acc_wr_addr(int i) { return nd_record.acc_addr[i]; }
long long nd_model_acc_wr_data(int i) { return (long long)nd_record.acc_data[i]; }

int nd_model_store_count(void) { return nd_record.nstore; }
int nd_model_store_port(int i) { return nd_record.store_port[i]; }
unsigned int nd_model_store_addr(int i) { return nd_record.store_addr[i]; }
long long nd_model_store_data(int i) { return (long long)nd_record.store_data[i]; }
unsigned int nd_model_store_strb(int i) { return nd_record.store_strb[i]; }

int nd_model_ptr_wr_count(void) { return nd_record.nptr; }
int nd_model_ptr_wr_port(int i) { return nd_record.ptr_port[i]; }
int nd_model_ptr_wr_kind(int i) { return nd_record.ptr_kind[i]; }
int nd_model_ptr_wr_idx(int i) { return nd_record.ptr_idx[i]; }
unsigned int nd_model_ptr_wr_data(int i) { return nd_record.ptr_data[i]; }

int nd_model_trap_cause(void) { return nd_record.cause; }
int nd_model_trap_mcause(void) { return nd_record.mcause; }
unsigned int nd_model_trap_epc(void) { return nd_record.epc; }
unsigned int nd_model_trap_tval(void) { return nd_record.tval; }

int nd_model_volatile_reg(void) { return nd_record.volatile_reg; }
unsigned int nd_model_volatile_mask(void)
{
  return nd_record.volatile_mask ? nd_record.volatile_mask : 0xffffffffu;
}

/* INTERRUPTS */
int nd_model_irq_pick(long long lines) { return irq_pick((uint64_t)lines); }

void nd_model_irq_take(int source, int skip)
{
  irq_taken.armed = source >= 0 && source < NUM_IRQS;
  irq_taken.source = source;
  irq_taken.skip = skip;
}

void nd_model_set_reg(int idx, unsigned int value)
{
  if (idx > 0 && idx < NUM_REGS)
    nd_state.reg[idx] = value;
}

/* FAULT INJECTION */
void nd_model_corrupt(unsigned int pc, int slot)
{
  if (slot >= 0 && slot < NUM_ASLOTS) {
    for (int n = 0; n < MAX_CORRUPT; n++)
      if (!corrupt_once[n].armed) {
        corrupt_once[n].armed = 1;
        corrupt_once[n].slot = slot;
        corrupt_once[n].pc = pc;
        break;
      }
  }
}

void nd_model_corrupt_operator(int slot, int opclass, int enable)
{
  uint32_t bit = 1u << (4 * slot + opclass);
  if (slot < 0 || slot >= NUM_ASLOTS || opclass < 0 || opclass > 3)
    return;
  corrupt_ops = enable ? (corrupt_ops | bit) : (corrupt_ops & ~bit);
}

void nd_model_corrupt_unit(int slot, int unit, int enable)
{
  uint32_t bit = 1u << (4 * slot + unit);
  if (slot < 0 || slot >= NUM_ASLOTS || unit < 0 || unit > 3)
    return;
  corrupt_units = enable ? (corrupt_units | bit) : (corrupt_units & ~bit);
}

void nd_model_stuck_fma_flags(int slot, int mask, int value)
{
  if (slot < 0 || slot >= NUM_ASLOTS)
    return;
  fma_flags_mask[slot] = mask & 0xff;
  fma_flags_value[slot] = value & 0xff;
}

void nd_model_stuck_value(int slot, int unit, long long value)
{
  if (slot >= 0 && slot < NUM_ASLOTS && unit >= 0 && unit < 4)
    vote_stuck_value(slot, unit, (uint64_t)value);
}

void nd_model_stuck_bits(int slot, int unit, long long mask, long long value)
{
  if (slot >= 0 && slot < NUM_ASLOTS && (unit == 0 || unit == 1))
    vote_stuck_bits(slot, unit, (uint64_t)mask, (uint64_t)value);
}

void nd_model_set_cycle(long long cycle) { vote_set_cycle((uint64_t)cycle); }
int nd_model_vote_records(void) { return vote_records(); }
int nd_model_vote_warnings(void) { return vote_warnings(); }
long long nd_model_vote_warning_cycle(void) { return vote_warning_cycle(); }

void nd_model_corrupt_clear(void)
{
  memset(corrupt_once, 0, sizeof(corrupt_once));
  corrupt_ops = 0;
  corrupt_units = 0;
  memset(fma_flags_mask, 0, sizeof(fma_flags_mask));
  expected_mcheck.armed = 0;
  nd_model_gen_clear();
}

void nd_model_mcheck_at(unsigned int pc, int mcause)
{
  expected_mcheck.armed = 1;
  expected_mcheck.pc = pc;
  expected_mcheck.mcause = mcause;
}

/* ARCHITECTURAL STATE */
unsigned int nd_model_get_reg(int idx) { return idx > 0 && idx < NUM_REGS ? nd_state.reg[idx] : 0; }
long long nd_model_get_acc(int idx) { return (long long)nd_state.acc[idx & 7]; }
unsigned int nd_model_get_csr(int addr) { return csr_read(addr); }
unsigned int nd_model_get_ptr(int kind, int idx) { return nd_state.ptr[kind & 3][idx & 7]; }

int nd_model_get_unchecked(int idx)
{
  if (idx >= 0 && idx < NUM_REGS)
    return nd_state.unchecked_reg[idx].valid;
  if (idx >= 0x100 && idx < 0x100 + NUM_ACCS)
    return nd_state.unchecked_acc[idx - 0x100].valid;
  return 0;
}
