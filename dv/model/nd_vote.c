#include <string.h>

#include "nd_model_int.h"

#define FLOG_ENTRIES 16
#define FLOG_WORDS 11
#define FLOG_GEN_RECORD (1u << 24)
#define NO_SLOT 7

/* Leak ticks closer than this to the commit of a voted bundle or of a
 * bucket read may fall on either side of the event in the core. */
#define LEAK_GUARD_BEFORE 32
#define LEAK_GUARD_AFTER 8

enum { OUT_MARKED = 0, OUT_PERMANENT = 1, OUT_TRANSIENT = 2, OUT_MCHECK = 3 };

/* one execution of a pair member or of the third slot */
typedef struct {
  uint64_t value;
  int flags;
  int bad; /* value unknown and wrong */
} exe_t;

typedef struct {
  int orig, dup, third;
  int opclass;
  exe_t e[3];
} vote_pair_t;

typedef struct {
  int slot, opclass, agree;
} marked_compare_t;

static struct {
  uint32_t perm;
  uint8_t bucket[NUM_ASLOTS][4];
  uint8_t run[NUM_ASLOTS][4];
  uint16_t count[NUM_ASLOTS][4];
  uint32_t weight, threshold, clear_run;
  uint32_t leak_period;
  uint32_t leak_count;  /* cycles since the last tick, counted from reset */
  uint64_t last_tick;   /* cycle of the last tick */
  uint64_t now;
  uint32_t log[FLOG_ENTRIES][FLOG_WORDS];
  uint32_t unknown[FLOG_ENTRIES][FLOG_WORDS];
  int newest, written, overflow, sel;
  int records, warnings;
  uint64_t warning_cycle; /* cycle of the first warning */
  vote_pair_t pairs[NUM_ASLOTS];
  int npairs;
  marked_compare_t compares[2 * NUM_ASLOTS];
  int ncompares;
  uint32_t stuck_known; /* one bit per slot and unit: the stuck value is known */
  uint64_t stuck_value[NUM_ASLOTS][4];
  uint64_t stuck_mask[NUM_ASLOTS][4]; /* bits held at stuck_value, the rest follow the result */
  uint8_t uncertain[NUM_ASLOTS][4];   /* the bucket may be one lower than modelled */
  uint8_t gen_bucket[NUM_GENS];
  uint8_t gen_run[NUM_GENS];
  uint16_t gen_count[NUM_GENS];
  uint8_t gen_uncertain[NUM_GENS];
  int gen_compare[NUM_GENS]; /* compare of a generator with one marked member, -1 for none */
} vote;

/* RESET */
void vote_reset(void)
{
  memset(&vote, 0, sizeof(vote));
  vote.weight = 8;
  vote.threshold = 12;
  vote.clear_run = 8;
  vote.leak_period = 1024;
  vote.newest = FLOG_ENTRIES - 1;
}

static void warn(void)
{
  if (!vote.warnings++)
    vote.warning_cycle = vote.now;
}

/* LEAK */
/* The leak counter runs from reset. It ticks in the cycle in which it has
 * reached LEAKPERIOD - 1 and starts again at zero, and a LEAKPERIOD write
 * leaves it running. */
static uint64_t next_tick(void)
{
  uint32_t left = vote.leak_count + 1 >= vote.leak_period ? 0 : vote.leak_period - 1 - vote.leak_count;
  return vote.now + left + 1;
}

static int leak_near(uint64_t cycle)
{
  if (!vote.leak_period)
    return 0;
  return (vote.last_tick && cycle - vote.last_tick <= LEAK_GUARD_BEFORE) ||
         next_tick() - cycle <= LEAK_GUARD_AFTER;
}

static void leak_tick(void)
{
  for (int s = 0; s < NUM_ASLOTS; s++)
    for (int c = 0; c < 4; c++)
      if (vote.bucket[s][c])
        vote.bucket[s][c]--;
  for (int g = 0; g < NUM_GENS; g++)
    if (vote.gen_bucket[g])
      vote.gen_bucket[g]--;
}

void vote_set_cycle(uint64_t cycle)
{
  while (vote.now < cycle) {
    vote.now++;
    if (!vote.leak_period)
      continue;
    if (vote.leak_count + 1 >= vote.leak_period) {
      leak_tick();
      vote.leak_count = 0;
      vote.last_tick = vote.now;
    } else {
      vote.leak_count++;
    }
  }
}

static int buckets_nonzero(int slot)
{
  for (int c = 0; c < 4; c++)
    if (vote.bucket[slot][c])
      return 1;
  return 0;
}

/* STUCK OPERATORS */
void vote_stuck_value(int slot, int unit, uint64_t value)
{
  vote_stuck_bits(slot, unit, ~(uint64_t)0, value);
}

void vote_stuck_bits(int slot, int unit, uint64_t mask, uint64_t value)
{
  vote.stuck_known |= 1u << (4 * slot + unit);
  vote.stuck_value[slot][unit] = value;
  vote.stuck_mask[slot][unit] = mask;
}

/* A stuck ALU or shifter whose held bits equal those of the right result
 * does no harm. Stuck MAC lanes are followed through the opcode
 * (arith_mac_stuck) and are stuck on every bit. */
int vote_stuck_harmless(const aop_t *op, int slot)
{
  int unit = op->opclass == CLASS_SHF ? 1 : 0;
  if (op->opclass != CLASS_ALU && op->opclass != CLASS_SHF)
    return 0;
  if (!((vote.stuck_known >> (4 * slot + unit)) & 1))
    return 0;
  return (uint32_t)((vote.stuck_value[slot][unit] ^ op->value) & vote.stuck_mask[slot][unit]) == 0;
}

int vote_stuck_lane(int slot, int lane, int64_t *value)
{
  if (!((vote.stuck_known >> (4 * slot + 2 + lane)) & 1))
    return 0;
  *value = (int64_t)vote.stuck_value[slot][2 + lane];
  return 1;
}

/* PAIRS OF THE BUNDLE */
void vote_begin(void)
{
  vote.npairs = 0;
  vote.ncompares = 0;
  for (int g = 0; g < NUM_GENS; g++)
    vote.gen_compare[g] = -1;
}

static int slot_has(int slot, int opclass) { return opclass != CLASS_FMA || slot < 3; }

static int marked(int slot, int opclass) { return (nd_state.faultvec >> (4 * slot + opclass)) & 1; }

static exe_t exe(uint64_t value, int flags, int bad)
{
  exe_t e;
  e.value = value;
  e.flags = flags;
  e.bad = bad;
  return e;
}

static int same(const exe_t *a, const exe_t *b)
{
  return !a->bad && !b->bad && a->value == b->value && a->flags == b->flags;
}

void vote_mismatch(int orig_slot, int orig_bad, uint64_t orig_value, int orig_flags,
                   const aop_t *dup)
{
  vote_pair_t *p = &vote.pairs[vote.npairs++];
  p->orig = orig_slot;
  p->dup = dup->slot;
  p->opclass = dup->opclass;
  p->e[0] = exe(orig_value, orig_flags, orig_bad);
  p->e[1] = exe(dup->value, dup->flags, dup->corrupt);
}

/* An operator counts once per bundle, and a disagreement wins. */
void vote_marked_compare(int slot, int opclass, int agree)
{
  for (int i = 0; i < vote.ncompares; i++) {
    marked_compare_t *m = &vote.compares[i];
    if (m->slot == slot && m->opclass == opclass) {
      m->agree &= agree;
      return;
    }
  }
  marked_compare_t *m = &vote.compares[vote.ncompares++];
  m->slot = slot;
  m->opclass = opclass;
  m->agree = agree;
}

/* FAULT LOG */
static uint32_t guard(uint64_t value) { return (uint32_t)(value >> 32) & 0xff; }

/* The next record, cleared, with its cycle and PC. */
static int log_open(uint32_t pc)
{
  int idx = (vote.newest + 1) % FLOG_ENTRIES;
  memset(vote.log[idx], 0, sizeof(vote.log[idx]));
  memset(vote.unknown[idx], 0, sizeof(vote.unknown[idx]));
  vote.log[idx][0] = (uint32_t)vote.now;
  vote.unknown[idx][0] = 0xffffffffu;
  vote.log[idx][1] = pc;
  return idx;
}

static void log_close(int idx)
{
  vote.newest = idx;
  if (vote.written < 255)
    vote.written++;
  if (vote.written > FLOG_ENTRIES)
    vote.overflow = 1;
  vote.records++;
}

static void log_record(uint32_t pc, const vote_pair_t *p, int marked_slot, int outcome,
                       const exe_t *third)
{
  int idx = log_open(pc);
  uint32_t *w = vote.log[idx];
  uint32_t *u = vote.unknown[idx];
  const exe_t *e[3] = {&p->e[0], &p->e[1], third};

  w[2] = (uint32_t)marked_slot | ((uint32_t)p->opclass << 4) | ((uint32_t)outcome << 8) |
         ((uint32_t)p->orig << 12) | ((uint32_t)p->dup << 16) |
         ((uint32_t)(p->third < 0 ? NO_SLOT : p->third) << 20);
  for (int i = 0; i < 3; i++) {
    w[3 + i] = (uint32_t)e[i]->value;
    w[6] |= guard(e[i]->value) << (8 * i);
    w[7] |= ((uint32_t)e[i]->flags & 0xff) << (8 * i);
    if (e[i]->bad) {
      u[3 + i] = 0xffffffffu;
      u[6] |= 0xffu << (8 * i);
      u[7] |= 0xffu << (8 * i);
    }
  }
  log_close(idx);
}

/* Words 3 to 5 hold the addresses and 8 to 10 the updated pointers of the
 * AGU copy, the checker copy and the third. */
static void log_generator(uint32_t pc, const int gens[3], int marked_gen, int outcome,
                          const uint64_t value[3])
{
  int idx = log_open(pc);
  uint32_t *w = vote.log[idx];

  w[2] = (uint32_t)marked_gen | ((uint32_t)outcome << 8) | ((uint32_t)gens[0] << 12) |
         ((uint32_t)gens[1] << 16) | ((uint32_t)gens[2] << 20) | FLOG_GEN_RECORD;
  for (int i = 0; i < 3; i++) {
    if (i == 2 && gens[2] == GEN_NONE)
      continue;
    w[3 + i] = (uint32_t)value[i];
    w[8 + i] = (uint32_t)(value[i] >> 32);
  }
  log_close(idx);
}

/* VOTE */
/* A charge of an empty bucket next to a leak tick leaves it one unit
 * uncertain, and a permanence decision that one unit would change cannot be
 * predicted. */
static void charge(uint8_t *bucket, uint8_t *run, uint16_t *count, uint8_t *uncertain, uint32_t bit,
                   int *outcome)
{
  uint32_t sum = *bucket + vote.weight;
  int near = leak_near(vote.now);

  if ((near || *uncertain) && *bucket > 0 && (sum - 1 > vote.threshold) != (sum > vote.threshold))
    warn();
  if (near && *bucket == 0)
    *uncertain = 1;

  *bucket = (uint8_t)(sum > 255 ? 255 : sum);
  nd_state.faultvec |= bit;
  *run = 0;
  if (*count < 0xffff)
    (*count)++;
  if (*bucket > vote.threshold) {
    vote.perm |= bit;
    *outcome = OUT_PERMANENT;
  } else {
    *outcome = OUT_MARKED;
  }
}

static void mark(int slot, int opclass, int *outcome)
{
  charge(&vote.bucket[slot][opclass], &vote.run[slot][opclass], &vote.count[slot][opclass],
         &vote.uncertain[slot][opclass], 1u << (4 * slot + opclass), outcome);
}

static int gen_mark(int gen)
{
  int outcome;
  charge(&vote.gen_bucket[gen], &vote.gen_run[gen], &vote.gen_count[gen], &vote.gen_uncertain[gen],
         1u << (GEN_FAULT_LSB + gen), &outcome);
  return outcome;
}

static int third_slot(const vote_pair_t *p)
{
  for (int s = 0; s < NUM_ASLOTS; s++)
    if (s != p->orig && s != p->dup && slot_has(s, p->opclass) && !marked(s, p->opclass))
      return s;
  return -1;
}

/* Votes every mismatching pair of the bundle, in slot order of the
 * duplicates, and returns the machine-check code or 0. A bundle that traps
 * for another reason is not voted. */
int vote_run(bundle_t *bundle, int other_trap, int (*operator_bad)(int slot, const aop_t *op))
{
  int mcause = 0;

  if (other_trap || vote.npairs == 0)
    return 0;

  /* every third slot is chosen from the fault vector at the mismatch */
  for (int i = 0; i < vote.npairs; i++)
    vote.pairs[i].third = third_slot(&vote.pairs[i]);

  for (int i = 0; i < vote.npairs; i++) {
    vote_pair_t *p = &vote.pairs[i];
    aop_t *dup = &bundle->a[p->dup];
    int outcome;

    if (p->third >= 0) {
      exe_t third = exe(dup->value, dup->flags, operator_bad(p->third, dup));
      if (same(&third, &p->e[0]) && !same(&third, &p->e[1])) {
        mark(p->dup, p->opclass, &outcome);
        log_record(bundle->pc, p, p->dup, outcome, &third);
      } else if (same(&third, &p->e[1]) && !same(&third, &p->e[0])) {
        mark(p->orig, p->opclass, &outcome);
        log_record(bundle->pc, p, p->orig, outcome, &third);
      } else {
        log_record(bundle->pc, p, NO_SLOT, OUT_MCHECK, &third);
        if (!mcause)
          mcause = MC_NO_MAJORITY;
      }
    } else {
      /* both members again on their own slots, with the duplicate's operands */
      exe_t again_orig = exe(dup->value, dup->flags, operator_bad(p->orig, dup));
      exe_t again_dup = exe(dup->value, dup->flags, operator_bad(p->dup, dup));
      if (same(&again_orig, &again_dup)) {
        log_record(bundle->pc, p, NO_SLOT, OUT_TRANSIENT, &again_dup);
      } else {
        log_record(bundle->pc, p, NO_SLOT, OUT_MCHECK, &again_dup);
        if (!mcause)
          mcause = MC_MISMATCH;
      }
    }
  }
  return mcause;
}

/* GENERATOR VOTE */
/* A generator counts once per bundle, and a disagreement wins. */
void vote_gen_compare(int gen, int agree)
{
  int *compare = &vote.gen_compare[gen];
  *compare = *compare < 0 ? agree : (*compare & agree);
}

/* gens holds the AGU, the checker and the third or GEN_NONE, value their
 * results. Returns the machine-check code or 0. */
int vote_gen_decide(uint32_t pc, const int gens[3], const uint64_t value[3])
{
  if (gens[2] == GEN_NONE) {
    log_generator(pc, gens, GEN_NONE, OUT_TRANSIENT, value);
    return 0;
  }
  if (value[2] == value[0]) {
    int outcome = gen_mark(gens[1]);
    log_generator(pc, gens, gens[1], outcome, value);
    return 0;
  }
  if (value[2] == value[1]) {
    int outcome = gen_mark(gens[0]);
    log_generator(pc, gens, gens[0], outcome, value);
    return 0;
  }
  log_generator(pc, gens, GEN_NONE, OUT_MCHECK, value);
  return MC_NO_MAJORITY;
}

/* CLEAR RUNS */
/* A clear takes effect from the next bundle, which the model decodes after
 * this commit. */
void vote_commit(void)
{
  for (int i = 0; i < vote.ncompares; i++) {
    marked_compare_t *m = &vote.compares[i];
    uint32_t bit = 1u << (4 * m->slot + m->opclass);
    uint8_t *run = &vote.run[m->slot][m->opclass];
    if (!(nd_state.faultvec & bit))
      continue;
    if (!m->agree) {
      *run = 0;
      continue;
    }
    if (*run < 255)
      (*run)++;
    if (vote.clear_run && !(vote.perm & bit) && *run >= vote.clear_run) {
      nd_state.faultvec &= ~bit;
      *run = 0;
    }
  }

  for (int g = 0; g < NUM_GENS; g++) {
    uint32_t bit = 1u << (GEN_FAULT_LSB + g);
    uint8_t *run = &vote.gen_run[g];
    if (vote.gen_compare[g] < 0 || !(nd_state.faultvec & bit))
      continue;
    if (!vote.gen_compare[g]) {
      *run = 0;
      continue;
    }
    if (*run < 255)
      (*run)++;
    if (vote.clear_run && !(vote.perm & bit) && *run >= vote.clear_run) {
      nd_state.faultvec &= ~bit;
      *run = 0;
    }
  }
}

/* CSRS */
int vote_csr(int csr)
{
  return csr == CSR_FAULTVEC || csr == CSR_FAULTPERM || csr == CSR_VOTECFG ||
         csr == CSR_LEAKPERIOD || (csr >= CSR_BUCKET0 && csr < CSR_BUCKET0 + NUM_ASLOTS) ||
         (csr >= CSR_LSBUCKET0 && csr < CSR_LSBUCKET0 + NUM_LSLOTS) ||
         (csr >= CSR_GENCOUNT0 && csr < CSR_GENCOUNT0 + NUM_GENS) ||
         csr == CSR_FLOGSTAT || csr == CSR_FLOGSEL ||
         (csr >= CSR_FAULTCOUNT0 && csr < CSR_FAULTCOUNT0 + 4 * NUM_ASLOTS) ||
         (csr >= CSR_FLOGWORD0 && csr < CSR_FLOGWORD0 + FLOG_WORDS);
}

int vote_csr_legal(int csr, int write, int supervisor)
{
  int writable = csr == CSR_FAULTVEC || csr == CSR_VOTECFG || csr == CSR_LEAKPERIOD ||
                 csr == CSR_FLOGSTAT || csr == CSR_FLOGSEL;
  return supervisor && (!write || writable);
}

uint32_t vote_csr_read(int csr)
{
  if (csr == CSR_FAULTVEC)
    return nd_state.faultvec;
  if (csr == CSR_FAULTPERM)
    return vote.perm;
  if (csr == CSR_VOTECFG)
    return vote.weight | (vote.threshold << 8) | (vote.clear_run << 16);
  if (csr == CSR_LEAKPERIOD)
    return vote.leak_period;
  if (csr >= CSR_BUCKET0 && csr < CSR_BUCKET0 + NUM_ASLOTS) {
    int slot = csr - CSR_BUCKET0;
    int uncertain = 0;
    for (int c = 0; c < 4; c++)
      uncertain |= vote.uncertain[slot][c];
    if (uncertain || (buckets_nonzero(slot) && leak_near(vote.now)))
      warn();
    return (uint32_t)vote.bucket[slot][0] | ((uint32_t)vote.bucket[slot][1] << 8) |
           ((uint32_t)vote.bucket[slot][2] << 16) | ((uint32_t)vote.bucket[slot][3] << 24);
  }
  if (csr >= CSR_LSBUCKET0 && csr < CSR_LSBUCKET0 + NUM_LSLOTS) {
    int l = csr - CSR_LSBUCKET0;
    int agu = 2 * l + GEN_AGU;
    int chk = 2 * l + GEN_CHK;
    if (vote.gen_uncertain[agu] || vote.gen_uncertain[chk] ||
        ((vote.gen_bucket[agu] || vote.gen_bucket[chk]) && leak_near(vote.now)))
      warn();
    return (uint32_t)vote.gen_bucket[agu] | ((uint32_t)vote.gen_bucket[chk] << 8);
  }
  if (csr >= CSR_GENCOUNT0 && csr < CSR_GENCOUNT0 + NUM_GENS)
    return vote.gen_count[csr - CSR_GENCOUNT0];
  if (csr == CSR_FLOGSTAT)
    return (uint32_t)vote.written | ((uint32_t)vote.newest << 8) |
           ((uint32_t)vote.overflow << 31);
  if (csr == CSR_FLOGSEL)
    return (uint32_t)vote.sel;
  if (csr >= CSR_FAULTCOUNT0 && csr < CSR_FAULTCOUNT0 + 4 * NUM_ASLOTS) {
    int n = csr - CSR_FAULTCOUNT0;
    return vote.count[n / 4][n % 4];
  }
  if (csr >= CSR_FLOGWORD0 && csr < CSR_FLOGWORD0 + FLOG_WORDS)
    return vote.log[vote.sel][csr - CSR_FLOGWORD0];
  return 0;
}

/* bits of a CSR read that the model does not predict */
uint32_t vote_csr_unknown(int csr)
{
  if (csr >= CSR_FLOGWORD0 && csr < CSR_FLOGWORD0 + FLOG_WORDS)
    return vote.unknown[vote.sel][csr - CSR_FLOGWORD0];
  return 0;
}

void vote_csr_write(int csr, uint32_t value)
{
  if (csr == CSR_FAULTVEC) {
    /* ground command: a 1 marks for good, a 0 clears everything of the operator */
    for (int s = 0; s < NUM_ASLOTS; s++)
      for (int c = 0; c < 4; c++) {
        uint32_t bit = 1u << (4 * s + c);
        if (value & bit) {
          nd_state.faultvec |= bit;
          vote.perm |= bit;
        } else {
          nd_state.faultvec &= ~bit;
          vote.perm &= ~bit;
          vote.bucket[s][c] = 0;
          vote.run[s][c] = 0;
          vote.uncertain[s][c] = 0;
        }
      }
    for (int g = 0; g < NUM_GENS; g++)
      vote_ground(GEN_FAULT_LSB + g, (value >> (GEN_FAULT_LSB + g)) & 1);
  } else if (csr == CSR_VOTECFG) {
    vote.weight = value & 0xff;
    vote.threshold = (value >> 8) & 0xff;
    vote.clear_run = (value >> 16) & 0xff;
  } else if (csr == CSR_LEAKPERIOD) {
    vote.leak_period = value & 0xffff;
  } else if (csr == CSR_FLOGSTAT) {
    vote.written = 0;
    vote.overflow = 0;
  } else if (csr == CSR_FLOGSEL) {
    vote.sel = (int)(value & 0xf);
  }
}

/* GROUND COMMAND */
/* Retiring sets the mark and its permanence. Clearing removes both with the
 * bucket and the clear run, as a FAULTVEC write does. */
void vote_ground(int op, int retire)
{
  uint32_t bit = 1u << op;

  if (retire) {
    nd_state.faultvec |= bit;
    vote.perm |= bit;
    return;
  }
  nd_state.faultvec &= ~bit;
  vote.perm &= ~bit;
  if (op >= GEN_FAULT_LSB) {
    int gen = op - GEN_FAULT_LSB;
    vote.gen_bucket[gen] = 0;
    vote.gen_run[gen] = 0;
    vote.gen_uncertain[gen] = 0;
  } else {
    vote.bucket[op / 4][op % 4] = 0;
    vote.run[op / 4][op % 4] = 0;
    vote.uncertain[op / 4][op % 4] = 0;
  }
}

/* FAULT LOG BY RECORD */
uint32_t vote_log_word(int record, int word)
{
  return word < FLOG_WORDS ? vote.log[record & 15][word] : 0;
}

uint32_t vote_log_unknown(int record, int word)
{
  return word < FLOG_WORDS ? vote.unknown[record & 15][word] : 0;
}

/* TESTBENCH VIEW */
int vote_records(void) { return vote.records; }
int vote_warnings(void) { return vote.warnings; }
long long vote_warning_cycle(void) { return (long long)vote.warning_cycle; }
