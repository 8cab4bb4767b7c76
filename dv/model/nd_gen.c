#include <string.h>

#include "nd_model_int.h"

#define MAX_FLIPS 16

/* INJECTED FAULTS */
static struct {
  uint64_t stuck_mask[NUM_GENS]; /* bits held at stuck_value */
  uint64_t stuck_value[NUM_GENS];
  struct {
    int armed;
    uint32_t pc;
    int gen;
    uint64_t mask;
  } flip[MAX_FLIPS];
  uint32_t again_pc; /* bundle replayed after a vote without a third */
  int again_accesses;
} gen;

void gen_reset(void) { memset(&gen, 0, sizeof(gen)); }

int gen_marked(int index) { return (nd_state.faultvec >> (GEN_FAULT_LSB + index)) & 1; }

/* Every generation by the generator in the next attempt of the bundle at pc
 * is flipped: its copy at C and a third it makes for the vote. */
uint64_t gen_output(int index, uint32_t pc, uint64_t right)
{
  uint64_t value = (right & ~gen.stuck_mask[index]) | (gen.stuck_value[index] & gen.stuck_mask[index]);
  for (int n = 0; n < MAX_FLIPS; n++)
    if (gen.flip[n].armed && gen.flip[n].pc == pc && gen.flip[n].gen == index)
      value ^= gen.flip[n].mask;
  return value;
}

void gen_attempt_done(uint32_t pc)
{
  for (int n = 0; n < MAX_FLIPS; n++)
    if (gen.flip[n].armed && gen.flip[n].pc == pc)
      gen.flip[n].armed = 0;
}

/* A halt at the boundary before the replayed bundle drops the replay, so the
 * bundle is voted again after resume rather than taking machine check 7. */
void gen_replay_dropped(void)
{
  gen.again_accesses = 0;
}

/* COMPARE AT C */
/* Returns the accesses with a mismatch of two unmarked generators, one bit
 * per load-store slot, and raises the machine checks of the compare. */
int gen_check(bundle_t *bundle, exc_t *exc)
{
  int mismatch = 0;
  int again = gen.again_accesses && gen.again_pc == bundle->pc;

  gen.again_accesses = 0;
  for (int l = 0; l < NUM_LSLOTS; l++) {
    const lop_t *op = &bundle->l[l];
    int agu = 2 * l + GEN_AGU;
    int chk = 2 * chk_slot(l) + GEN_CHK;
    if (!op->valid || !op->generated)
      continue;
    if (op->agu_err && op->chk_err)
      exc_raise(exc, CAUSE_MCHECK, MC_BOTH_MARKED, MC_BOTH_MARKED, op->slot);
    else if (op->agu_err)
      vote_gen_compare(agu, !op->diff);
    else if (op->chk_err)
      vote_gen_compare(chk, !op->diff);
    else if (op->diff)
      mismatch |= 1 << l;
  }

  /* the same access mismatching again in the replay is not voted */
  if (again && (mismatch & again)) {
    exc_raise(exc, CAUSE_MCHECK, MC_AGU, MC_AGU, -16);
    return 0;
  }
  return mismatch;
}

/* VOTE */
/* The third for access l is the AGU of the slot outside the pair, else the
 * first generator in index order, either unmarked and outside every
 * mismatching pair of the bundle. All are chosen before any vote marks. */
int gen_vote(bundle_t *bundle, int mismatch)
{
  int members = 0;
  int third[NUM_LSLOTS];
  int mcause = 0;

  for (int l = 0; l < NUM_LSLOTS; l++)
    if ((mismatch >> l) & 1)
      members |= (1 << (2 * l + GEN_AGU)) | (1 << (2 * chk_slot(l) + GEN_CHK));

  for (int l = 0; l < NUM_LSLOTS; l++) {
    int preferred = 2 * chk_slot(chk_slot(l)) + GEN_AGU;
    third[l] = GEN_NONE;
    if (!((mismatch >> l) & 1))
      continue;
    if (!gen_marked(preferred) && !((members >> preferred) & 1)) {
      third[l] = preferred;
      continue;
    }
    for (int g = 0; g < NUM_GENS; g++)
      if (!gen_marked(g) && !((members >> g) & 1)) {
        third[l] = g;
        break;
      }
  }

  for (int l = 0; l < NUM_LSLOTS; l++) {
    const lop_t *op = &bundle->l[l];
    int gens[3];
    uint64_t value[3];
    if (!((mismatch >> l) & 1))
      continue;
    gens[0] = 2 * l + GEN_AGU;
    gens[1] = 2 * chk_slot(l) + GEN_CHK;
    gens[2] = third[l];
    value[0] = op->gen_agu;
    value[1] = op->gen_chk;
    value[2] = third[l] == GEN_NONE ? 0 : gen_output(third[l], bundle->pc, op->gen_right);
    int code = vote_gen_decide(bundle->pc, gens, value);
    if (code && !mcause)
      mcause = code;
    if (third[l] == GEN_NONE) {
      gen.again_pc = bundle->pc;
      gen.again_accesses |= 1 << l;
    }
  }
  return mcause;
}

/* TESTBENCH CALLS */
/* A mask of zero frees the generator. */
void nd_model_gen_stuck_bits(int index, long long mask, long long value)
{
  if (index < 0 || index >= NUM_GENS)
    return;
  gen.stuck_mask[index] = (uint64_t)mask;
  gen.stuck_value[index] = (uint64_t)value;
}

void nd_model_gen_flip(unsigned int pc, int index, long long mask)
{
  if (index < 0 || index >= NUM_GENS)
    return;
  for (int n = 0; n < MAX_FLIPS; n++)
    if (!gen.flip[n].armed) {
      gen.flip[n].armed = 1;
      gen.flip[n].pc = pc;
      gen.flip[n].gen = index;
      gen.flip[n].mask = (uint64_t)mask;
      return;
    }
}

void nd_model_gen_clear(void)
{
  memset(gen.stuck_mask, 0, sizeof(gen.stuck_mask));
  memset(gen.flip, 0, sizeof(gen.flip));
}
