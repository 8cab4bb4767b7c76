#include <string.h>

#include "nd_model_int.h"

#define NUM_BREAK 4
#define NUM_WATCH 2
#define ALL_BITS 0xffffffffu

/* A breakpoint or watchpoint write while the core runs applies to bundles
 * that reach D or E1 after it. The model does not know which bundles are
 * past D then, so for this many steps a bundle may see the old or the new
 * registers. D to C holds at most six bundles. */
#define SETTLE_STEPS 8

/* APB MAP */
enum {
  APB_DCTRL = 0x000,
  APB_DSTATUS = 0x004,
  APB_DPC = 0x008,
  APB_BP0 = 0x040,
  APB_WP0 = 0x060,
  APB_TCMADDR = 0x100,
  APB_TCMDATA = 0x104,
  APB_FAULTVEC = 0x200,
  APB_FAULTPERM = 0x204,
  APB_FLOGSTAT = 0x208,
  APB_BUCKET0 = 0x210,
  APB_LSBUCKET0 = 0x220,
  APB_FAULTCOUNT0 = 0x240,
  APB_GROUND = 0x280,
  APB_GENCOUNT0 = 0x2c0,
  APB_REG0 = 0x400,
  APB_ACC0 = 0x500,
  APB_PTR0 = 0x580,
  APB_CSR0 = 0x800,
  APB_FLOGPTR0 = 0xd00,
  APB_FLOG0 = 0xe00
};

enum { CMD_HALT = 1, CMD_RESUME = 2, CMD_STEP = 4, CMD_SOFTRESET = 8 };

enum { STEP_NONE = 0, STEP_ARMED = 1, STEP_DONE = 2 };

#define TCM_HOLE_BASE 0x10000u
#define TCM_HOLE_LIMIT 0x1ffffu
#define TCM_ADDR_MASK 0x3fffcu
#define GROUND_MASK 0x11fu
#define GROUND_OPERATOR 0x1fu
#define GROUND_LIMIT (GEN_FAULT_LSB + NUM_GENS)
#define GROUND_RETIRE 0x100u

static struct {
  int reason;
  int alt_reason; /* the other reason the core may give, or -1 */
  uint32_t hits;  /* breakpoints in bits 3:0, watchpoints in 5:4 */
  int request;
  int soft;
  int soft_halt; /* DCTRL.HALT written while the soft reset was pending */
  int step;
  int skip;
  int after_vote;
  int expected; /* reason of the halt that the last ND_STEP_DEBUG predicted */
  uint32_t bp[NUM_BREAK];
  uint32_t wp_addr[NUM_WATCH], wp_mask[NUM_WATCH], wp_ctrl[NUM_WATCH];
  int settle; /* steps left that may still see the registers below */
  uint32_t old_bp[NUM_BREAK];
  uint32_t old_wp_addr[NUM_WATCH], old_wp_mask[NUM_WATCH], old_wp_ctrl[NUM_WATCH];
  uint32_t tcm_addr;
  int ground_waiting;
  uint32_t ground_last;
} dbg;

/* fetch_enable_i is a port, so it survives every reset */
static int fetch_enable_level = 1;

/* RESET STATE */
static void leave_reset_state(void)
{
  if (nd_state.halted && dbg.reason == ND_HALT_RESET && fetch_enable_level) {
    nd_state.halted = 0;
    dbg.skip = 0;
  }
}

static void enter_reset_state(void)
{
  nd_state.halted = 1;
  nd_state.pc = 0;
  dbg.reason = ND_HALT_RESET;
  dbg.alt_reason = -1;
  dbg.hits = 0;
  dbg.request = 0;
  dbg.soft = 0;
  dbg.soft_halt = 0;
  dbg.step = STEP_NONE;
  dbg.skip = 0;
  dbg.after_vote = 0;
  leave_reset_state();
}

void debug_reset(void)
{
  memset(&dbg, 0, sizeof(dbg));
  dbg.expected = -1;
  enter_reset_state();
}

/* The fault state, the memories, the debug registers and the injected
 * faults of the test stay. */
static void soft_reset(void)
{
  uint32_t faultvec = nd_state.faultvec;
  int halt_kept = dbg.soft_halt;

  memset(&nd_state, 0, sizeof(nd_state));
  nd_state.status = ST_SUPERVISOR;
  nd_state.faultvec = faultvec;
  model_soft_reset();
  enter_reset_state();

  /* the core leaves the reset halted, and fetch_enable_i cannot start it */
  if (halt_kept) {
    nd_state.halted = 1;
    dbg.reason = ND_HALT_REQUEST;
  }
}

/* GROUND */
static void ground_apply(void)
{
  if (!dbg.ground_waiting)
    return;
  dbg.ground_waiting = 0;
  vote_ground((int)(dbg.ground_last & GROUND_OPERATOR), (dbg.ground_last & GROUND_RETIRE) != 0);
}

/* HALT ENTRY */
static void enter_halt(int reason, int alt_reason, uint32_t hits)
{
  nd_state.halted = 1;
  dbg.reason = reason;
  dbg.alt_reason = alt_reason;
  dbg.hits = hits;
  dbg.request = 0;
  dbg.step = STEP_NONE;
  dbg.skip = 0;
  dbg.settle = 0;
  ground_apply();
  if (dbg.soft)
    soft_reset();
}

/* MATCHES */
/* old selects the registers from before a write made while running */
static uint32_t break_hits(uint32_t pc, int old)
{
  const uint32_t *bp = old ? dbg.old_bp : dbg.bp;
  uint32_t hits = 0;
  for (int i = 0; i < NUM_BREAK; i++)
    if ((bp[i] & 1) && (bp[i] & ~1u) == (pc & ~1u))
      hits |= 1u << i;
  return hits;
}

static uint32_t watch_hits(const bundle_t *bundle, int old)
{
  const uint32_t *wp_addr = old ? dbg.old_wp_addr : dbg.wp_addr;
  const uint32_t *wp_mask = old ? dbg.old_wp_mask : dbg.wp_mask;
  const uint32_t *wp_ctrl = old ? dbg.old_wp_ctrl : dbg.wp_ctrl;
  bundle_t copy = *bundle;
  exc_t scratch;
  uint32_t hits = 0;

  memset(&scratch, 0, sizeof(scratch));
  lsu_address(&copy, &scratch);
  for (int i = 0; i < NUM_LSLOTS; i++) {
    const lop_t *op = &copy.l[i];
    if (!op->valid || (op->opcode != 0x01 && op->opcode != 0x02))
      continue;
    uint32_t kind = op->opcode == 0x01 ? 1u : 2u;
    for (int j = 0; j < NUM_WATCH; j++)
      if ((wp_ctrl[j] & kind) && ((op->addr ^ wp_addr[j]) & wp_mask[j]) == 0)
        hits |= 1u << (NUM_BREAK + j);
  }
  return hits;
}

static uint32_t hits_of(const bundle_t *bundle, int decoded, int old)
{
  uint32_t found = break_hits(bundle->pc, old);
  if (decoded)
    found |= watch_hits(bundle, old);
  return found;
}

static int match_reason(uint32_t found)
{
  if (found & ((1u << NUM_BREAK) - 1))
    return ND_HALT_BREAK;
  if (found)
    return ND_HALT_WATCH;
  return -1;
}

/* Reason of a halt due before the bundle, or -1. A halt at the boundary
 * after a vote examines no bundle, so it shows no hits. Inside the window
 * of a running write the halt is due when either set of registers asks for
 * it, and *sure is cleared when the two sets differ for this bundle. */
static int debug_due(const bundle_t *bundle, int decoded, uint32_t *hits, int *sure)
{
  uint32_t found = hits_of(bundle, decoded, 0);
  uint32_t found_old = dbg.settle ? hits_of(bundle, decoded, 1) : found;
  *hits = found;
  *sure = found == found_old;

  if (dbg.step == STEP_DONE) {
    if (dbg.after_vote) {
      *hits = 0;
      *sure = 1;
    }
    return ND_HALT_STEP;
  }
  if (dbg.skip)
    return -1;
  return match_reason(found | found_old);
}

/* called by the step for the bundle it is about to run */
int debug_before(const bundle_t *bundle, int decoded)
{
  uint32_t hits, found_old;
  int sure;
  int reason = debug_due(bundle, decoded, &hits, &sure);

  /* the core may halt here or run on, and either is checked at the halt */
  found_old = dbg.settle ? hits_of(bundle, decoded, 1) : hits;
  if (reason != ND_HALT_STEP && !dbg.skip &&
      match_reason(hits) != match_reason(found_old))
    reason = -1;
  dbg.expected = reason;
  return reason;
}

/* called by the step after the bundle committed or trapped */
void debug_after(int result, int voted)
{
  dbg.skip = 0;
  dbg.after_vote = result == ND_STEP_COMMIT && voted;
  if (dbg.settle)
    dbg.settle--;
  if (result == ND_STEP_HALT) {
    enter_halt(ND_HALT_INSTR, -1, 0);
    return;
  }
  if (dbg.step == STEP_ARMED)
    dbg.step = STEP_DONE;
}

/* a halt right after the votes of a bundle shows no hits */
void debug_voted(void) { dbg.after_vote = 1; }

/* THE CORE HALTED BEFORE PC */
int nd_model_dbg_halt(unsigned int pc)
{
  bundle_t bundle;
  exc_t scratch;
  uint32_t hits;
  int sure;
  int decoded = 1;
  int alt = -1;
  int waiting = dbg.request || dbg.soft;

  if (nd_state.halted)
    return -1;
  if (pc != nd_state.pc)
    return -2;

  /* the bundle as decode sees it, with no side effect */
  memset(&bundle, 0, sizeof(bundle));
  memset(&scratch, 0, sizeof(scratch));
  bundle.pc = pc;
  for (int i = 0; i < MAX_SYL; i++) {
    uint32_t addr = pc + 6u * (uint32_t)i;
    if ((pc & 1) || addr + 6 > ITCM_BYTES) {
      decoded = 0;
      break;
    }
    mem_read_bytes(addr, 6, &bundle.syl[bundle.nsyl]);
    if ((bundle.syl[bundle.nsyl++] >> 47) & 1)
      break;
  }
  bundle.fallthrough = pc + 6u * (uint32_t)bundle.nsyl;
  if (decoded)
    decode_bundle(&bundle);

  int reason = debug_due(&bundle, decoded, &hits, &sure);
  if (reason >= 0 && (waiting || !sure))
    alt = ND_HALT_REQUEST;
  if (reason < 0) {
    if (!waiting)
      return -1;
    reason = ND_HALT_REQUEST;
    if (dbg.after_vote)
      hits = 0;
  }
  enter_halt(reason, alt, hits);
  return reason;
}

int nd_model_dbg_expected(void) { return dbg.expected; }
int nd_model_dbg_reason(void) { return nd_state.halted ? dbg.reason : -1; }

/* GROUND SHOWN ON THE TRACE */
int nd_model_dbg_ground(void)
{
  if (!dbg.ground_waiting)
    return -1;
  ground_apply();
  return 0;
}

int nd_model_dbg_ground_waiting(void) { return dbg.ground_waiting; }

/* FETCH ENABLE */
void nd_model_fetch_enable(int level)
{
  fetch_enable_level = level != 0;
  leave_reset_state();
}

/* APB DECODE */
static int halted_only(unsigned int addr)
{
  return (addr >= APB_REG0 && addr < APB_REG0 + 4 * NUM_REGS) ||
         (addr >= APB_ACC0 && addr < APB_ACC0 + 8 * NUM_ACCS) ||
         (addr >= APB_PTR0 && addr < APB_PTR0 + 4 * 4 * NUM_PTRS) ||
         (addr >= APB_CSR0 && addr < APB_CSR0 + 4 * 0x100);
}

static int watch_register(unsigned int addr, int *j, int *field)
{
  if (addr < APB_WP0 || addr >= APB_WP0 + 16 * NUM_WATCH)
    return 0;
  *j = (int)(addr - APB_WP0) / 16;
  *field = (int)(addr - APB_WP0) % 16 / 4;
  return *field < 3;
}

static int state_reachable(void) { return nd_state.halted && !dbg.soft; }

static int tcm_hole(uint32_t addr) { return addr >= TCM_HOLE_BASE && addr <= TCM_HOLE_LIMIT; }

static uint32_t tcm_read(uint32_t addr)
{
  uint64_t word;
  mem_read_bytes(addr, 4, &word);
  return (uint32_t)word;
}

static void tcm_write(uint32_t addr, uint32_t data)
{
  uint32_t lane = addr & 4u;
  nd_model_mem_write(addr & ~7u, (long long)((uint64_t)data << (8 * lane)), 0xfu << lane);
}

/* register, accumulator, pointer and CSR space of an address in it */
static int state_write(unsigned int addr, uint32_t data)
{
  if (addr < APB_ACC0) {
    int idx = (int)(addr - APB_REG0) / 4;
    if (idx > 0) {
      nd_state.reg[idx] = data;
      nd_state.reg_ecc[idx] = 0;
    }
    return 0;
  }
  if (addr < APB_PTR0) {
    int idx = (int)(addr - APB_ACC0) / 8;
    uint64_t *acc = &nd_state.acc[idx];
    if (addr & 4)
      *acc = (*acc & 0xffffffffull) | ((uint64_t)(data & 0xff) << 32);
    else
      *acc = (*acc & ~0xffffffffull) | data;
    nd_state.acc_ecc[idx] = 0;
    return 0;
  }
  if (addr < APB_CSR0) {
    int n = (int)(addr - APB_PTR0) / 4;
    nd_state.ptr[n / NUM_PTRS][n % NUM_PTRS] = data;
    nd_state.ptr_ecc[n / NUM_PTRS][n % NUM_PTRS] = 0;
    return 0;
  }
  int csr = (int)(addr - APB_CSR0) / 4;
  if (!csr_legal(csr, 1, 1))
    return 1;
  csr_write(csr, data);
  return 0;
}

static int state_read(unsigned int addr, uint32_t *value, uint32_t *mask)
{
  *mask = ALL_BITS;
  if (addr < APB_ACC0) {
    int idx = (int)(addr - APB_REG0) / 4;
    *value = idx ? nd_state.reg[idx] : 0;
    return idx && nd_state.reg_ecc[idx] >= 2;
  }
  if (addr < APB_PTR0) {
    int idx = (int)(addr - APB_ACC0) / 8;
    uint64_t acc = nd_state.acc[idx];
    *value = (addr & 4) ? (uint32_t)(acc >> 32) & 0xff : (uint32_t)acc;
    if (addr & 4)
      *mask = 0xff;
    return nd_state.acc_ecc[idx] >= 2;
  }
  if (addr < APB_CSR0) {
    int n = (int)(addr - APB_PTR0) / 4;
    *value = nd_state.ptr[n / NUM_PTRS][n % NUM_PTRS];
    return nd_state.ptr_ecc[n / NUM_PTRS][n % NUM_PTRS] != 0;
  }
  int csr = (int)(addr - APB_CSR0) / 4;
  if (!csr_legal(csr, 0, 1))
    return 1;
  *value = csr_read(csr);
  if (csr == CSR_CYCLE || csr == CSR_CYCLEH || csr == CSR_BANKSTALL || csr == CSR_IRQPEND0 ||
      csr == CSR_IRQPEND1)
    *mask = 0;
  else if (vote_csr(csr))
    *mask = ~vote_csr_unknown(csr);
  return 0;
}

/* APB WRITE */
/* Called ahead of a breakpoint or watchpoint write that the core takes while
 * it runs. The registers before it stay in force, beside the new ones, for
 * the next SETTLE_STEPS steps. */
void nd_model_dbg_running_write(void)
{
  if (nd_state.halted)
    return;
  if (!dbg.settle) {
    memcpy(dbg.old_bp, dbg.bp, sizeof(dbg.bp));
    memcpy(dbg.old_wp_addr, dbg.wp_addr, sizeof(dbg.wp_addr));
    memcpy(dbg.old_wp_mask, dbg.wp_mask, sizeof(dbg.wp_mask));
    memcpy(dbg.old_wp_ctrl, dbg.wp_ctrl, sizeof(dbg.wp_ctrl));
  }
  dbg.settle = SETTLE_STEPS;
}

int nd_model_dbg_write(unsigned int addr, unsigned int data)
{
  int j, field;

  addr &= 0xffcu;
  if (halted_only(addr)) {
    if (!state_reachable())
      return 1;
    return state_write(addr, data);
  }

  if (addr == APB_DCTRL) {
    unsigned int command = data & 0xfu;
    if (command & (command - 1))
      return 1;
    if ((command & (CMD_RESUME | CMD_STEP)) && !nd_state.halted)
      return 1;
    if ((command & (CMD_RESUME | CMD_STEP)) && dbg.soft)
      return 1;
    if (command == CMD_HALT) {
      if (dbg.soft)
        dbg.soft_halt = 1;
      if (!nd_state.halted)
        dbg.request = 1;
      else if (dbg.reason == ND_HALT_RESET)
        dbg.reason = ND_HALT_REQUEST;
    } else if (command == CMD_RESUME || command == CMD_STEP) {
      nd_state.halted = 0;
      dbg.skip = 1;
      dbg.after_vote = 0;
      dbg.step = command == CMD_STEP ? STEP_ARMED : STEP_NONE;
    } else if (command == CMD_SOFTRESET) {
      dbg.soft = 1;
      if (nd_state.halted)
        soft_reset();
    }
    return 0;
  }
  if (addr == APB_DPC) {
    if (!state_reachable())
      return 1;
    nd_state.pc = data & ~1u;
    return 0;
  }
  if (addr >= APB_BP0 && addr < APB_BP0 + 4 * NUM_BREAK) {
    dbg.bp[(addr - APB_BP0) / 4] = data;
    return 0;
  }
  if (watch_register(addr, &j, &field)) {
    if (field == 0)
      dbg.wp_addr[j] = data;
    else if (field == 1)
      dbg.wp_mask[j] = data;
    else
      dbg.wp_ctrl[j] = data & 3u;
    return 0;
  }
  if (addr == APB_TCMADDR) {
    dbg.tcm_addr = data & TCM_ADDR_MASK;
    return 0;
  }
  if (addr == APB_TCMDATA) {
    if (tcm_hole(dbg.tcm_addr))
      return 1;
    tcm_write(dbg.tcm_addr, data);
    dbg.tcm_addr = (dbg.tcm_addr + 4) & TCM_ADDR_MASK;
    return 0;
  }
  if (addr == APB_GROUND) {
    /* operator 15 would be the FMA of A3, which does not exist */
    uint32_t op = data & GROUND_OPERATOR;
    if (dbg.ground_waiting || op == 4u * (NUM_ASLOTS - 1) + CLASS_FMA || op >= GROUND_LIMIT)
      return 1;
    dbg.ground_last = data & GROUND_MASK;
    dbg.ground_waiting = 1;
    if (nd_state.halted)
      ground_apply();
    return 0;
  }
  return 1;
}

/* APB READ */
/* Returns 1 when the read gets pslverr, 2 when the model cannot tell. mask
 * clears the bits that the model does not predict. */
int nd_model_dbg_read(unsigned int addr, unsigned int *value, unsigned int *mask)
{
  int j, field;
  int running = !nd_state.halted;

  addr &= 0xffcu;
  *value = 0;
  *mask = ALL_BITS;

  if (halted_only(addr)) {
    if (!state_reachable())
      return 1;
    return state_read(addr, value, mask);
  }

  switch (addr) {
  case APB_DCTRL:
    *value = (uint32_t)dbg.request | ((uint32_t)dbg.soft << 3);
    if (running)
      *mask = 0;
    return 0;
  case APB_DSTATUS:
    *value = (uint32_t)nd_state.halted | ((uint32_t)(nd_state.halted ? dbg.reason : 0) << 4) |
             ((nd_state.halted ? dbg.hits : 0) << 8) | ((uint32_t)nd_state.machine_check << 16) |
             ((uint32_t)dbg.ground_waiting << 17) | ((uint32_t)dbg.soft << 18);
    *mask = 0x1u | 0x70u | 0x3f00u | (1u << 16) | (1u << 17) | (1u << 18);
    if (nd_state.halted && dbg.alt_reason >= 0)
      *mask &= ~0x3f70u;
    if (running)
      *mask = 0x1u;
    return 0;
  case APB_DPC:
    if (running)
      return 2;
    *value = nd_state.pc & ~1u;
    return 0;
  case APB_TCMADDR:
    *value = dbg.tcm_addr;
    return 0;
  case APB_TCMDATA:
    /* a word with two bad bits gets pslverr and TCMADDR stays */
    if (tcm_hole(dbg.tcm_addr) || mem_ecc_read(dbg.tcm_addr, 4) >= 2)
      return 1;
    *value = tcm_read(dbg.tcm_addr);
    dbg.tcm_addr = (dbg.tcm_addr + 4) & TCM_ADDR_MASK;
    return 0;
  case APB_FAULTVEC:
    *value = csr_read(CSR_FAULTVEC);
    return 0;
  case APB_FAULTPERM:
    *value = csr_read(CSR_FAULTPERM);
    return 0;
  case APB_FLOGSTAT:
    *value = csr_read(CSR_FLOGSTAT);
    return 0;
  case APB_GROUND:
    *value = dbg.ground_last | ((uint32_t)dbg.ground_waiting << 31);
    if (running)
      *mask = ~(1u << 31);
    return 0;
  default:
    break;
  }

  if (addr >= APB_BP0 && addr < APB_BP0 + 4 * NUM_BREAK) {
    *value = dbg.bp[(addr - APB_BP0) / 4];
    return 0;
  }
  if (watch_register(addr, &j, &field)) {
    *value = field == 0 ? dbg.wp_addr[j] : field == 1 ? dbg.wp_mask[j] : dbg.wp_ctrl[j];
    if (field == 2)
      *mask = 3u;
    return 0;
  }
  if (addr >= APB_BUCKET0 && addr < APB_BUCKET0 + 4 * NUM_ASLOTS) {
    *value = csr_read(CSR_BUCKET0 + (int)(addr - APB_BUCKET0) / 4);
    return 0;
  }
  if (addr >= APB_LSBUCKET0 && addr < APB_LSBUCKET0 + 4 * NUM_LSLOTS) {
    *value = csr_read(CSR_LSBUCKET0 + (int)(addr - APB_LSBUCKET0) / 4);
    return 0;
  }
  if (addr >= APB_GENCOUNT0 && addr < APB_GENCOUNT0 + 4 * NUM_GENS) {
    *value = csr_read(CSR_GENCOUNT0 + (int)(addr - APB_GENCOUNT0) / 4);
    return 0;
  }
  /* words 8 to 10 of each record, the fourth address of a group is unlisted */
  if (addr >= APB_FLOGPTR0 && addr < APB_FLOG0) {
    int record = (int)(addr - APB_FLOGPTR0) / 16;
    int word = (int)(addr - APB_FLOGPTR0) % 16 / 4;
    if (word == 3)
      return 1;
    *value = vote_log_word(record, 8 + word);
    *mask = ~vote_log_unknown(record, 8 + word);
    return 0;
  }
  if (addr >= APB_FAULTCOUNT0 && addr < APB_FAULTCOUNT0 + 16 * NUM_ASLOTS) {
    *value = csr_read(CSR_FAULTCOUNT0 + (int)(addr - APB_FAULTCOUNT0) / 4);
    return 0;
  }
  if (addr >= APB_FLOG0) {
    int record = (int)(addr - APB_FLOG0) / 32;
    int word = (int)(addr - APB_FLOG0) % 32 / 4;
    *value = vote_log_word(record, word);
    *mask = ~vote_log_unknown(record, word);
    return 0;
  }
  return 1;
}
