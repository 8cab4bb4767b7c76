#include <stdint.h>
#include <stdio.h>

#include "nd_model.h"
#include "nd_model_int.h"

static int passed, failed;
static uint32_t code_pc;

/* ENCODERS */
static uint64_t arith(int slot, int op, int dst, int s1, int s2, int ctl, int mod, int ref, int fu)
{
  return ((uint64_t)slot << 44) | ((uint64_t)op << 38) | ((uint64_t)dst << 32) |
         ((uint64_t)s1 << 26) | ((uint64_t)s2 << 19) | ((uint64_t)ctl << 7) |
         ((uint64_t)mod << 6) | ((uint64_t)ref << 2) | (uint64_t)fu;
}

static uint64_t arith_imm(int slot, int op, int dst, int s1, int imm, int mod, int ref, int fu)
{
  return ((uint64_t)slot << 44) | ((uint64_t)op << 38) | ((uint64_t)dst << 32) |
         ((uint64_t)s1 << 26) | (1ull << 25) | ((uint64_t)(imm & 0x3ffff) << 7) |
         ((uint64_t)mod << 6) | ((uint64_t)ref << 2) | (uint64_t)fu;
}

static uint64_t lsu(int slot, int op, int reg, int ptr, int size, int amode, int offset)
{
  return ((uint64_t)slot << 44) | ((uint64_t)op << 38) | ((uint64_t)reg << 32) |
         ((uint64_t)ptr << 29) | ((uint64_t)size << 27) | ((uint64_t)amode << 24) |
         (uint64_t)(offset & 0xffff);
}

static uint64_t pseti(int slot, int kind, int index, uint32_t value)
{
  return ((uint64_t)slot << 44) | (4ull << 38) | ((uint64_t)kind << 36) |
         ((uint64_t)index << 33) | value;
}

static uint64_t branch(int op, uint64_t low) { return (6ull << 44) | ((uint64_t)op << 38) | low; }

/* PROGRAM BUILDING */
static void put_syllable(uint32_t addr, uint64_t syl)
{
  for (int i = 0; i < 6; i++) {
    uint32_t byte = addr + (uint32_t)i;
    nd_model_mem_write(byte & ~7u, (long long)(((syl >> (8 * i)) & 0xff) << (8 * (byte & 7))),
                       1u << (byte & 7));
  }
}

static void bundle(int n, const uint64_t *syl)
{
  for (int i = 0; i < n; i++) {
    uint64_t s = syl[i] | (i == n - 1 ? 1ull << 47 : 0);
    put_syllable(code_pc, s);
    code_pc += 6;
  }
}

#define BUNDLE(...)                                   \
  do {                                                \
    uint64_t list_[] = {__VA_ARGS__};                 \
    bundle(sizeof(list_) / sizeof(list_[0]), list_); \
  } while (0)

static void start(void)
{
  nd_model_reset();
  for (uint32_t a = 0; a < 0x400; a += 8)
    nd_model_mem_write(a, 0, 0xff);
  code_pc = 0;
}

/* Set registers r1 to r4 with same-bundle ADD pairs of immediates. */
static void set_reg(int reg, int value)
{
  BUNDLE(arith_imm(0, 0x01, reg, 0, value, 0, 0, 1), arith_imm(1, 0x01, reg, 0, value, 1, 0, 0));
}

static void check(const char *name, long long seen, long long expected)
{
  if (seen == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: expected %llx, seen %llx\n", name, expected, seen);
  }
}

static int run(int steps)
{
  int result = ND_STEP_COMMIT;
  for (int i = 0; i < steps; i++)
    result = nd_model_step();
  return result;
}

/* CHECKS */
static void test_alu_pairs(void)
{
  start();
  set_reg(1, -1);
  set_reg(2, 0x7fff);
  BUNDLE(arith(0, 0x03, 3, 1, 2, 0, 0, 5, 2), arith(2, 0x03, 3, 1, 2, 0, 1, 5, 0));
  run(3);
  check("add imm", nd_model_get_reg(1), 0xffffffff);
  check("adds result", nd_model_get_reg(3), 0x7ffe);
  check("pair writes on duplicate port", nd_model_reg_wr_port(0), 2);

  start();
  set_reg(1, -1);
  BUNDLE(arith_imm(0, 0x24, 3, 1, 31, 0, 1, 3), arith_imm(3, 0x24, 3, 1, 31, 1, 1, 0));
  BUNDLE(branch(0x06, (4ull << 29) | 0x007));
  run(3);
  check("slls of -1 by 31", nd_model_get_reg(3), 0x80000000);
  check("flags not set", nd_model_get_reg(4), 0);
}

/* The lane products of the stuck-lane path, with no lane stuck, must add
 * up to the results of the arithmetic notes. */
static void test_mac_lanes(void)
{
  uint64_t x = 0x9e3779b97f4a7c15ull;
  int wrong = 0;
  for (int i = 0; i < 200000; i++) {
    aop_t op = {0};
    state_t state = {0};
    int flags;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    op.opclass = CLASS_MAC;
    op.opcode = 0x30 + (int)(x % 9);
    op.ctl = (int)(x >> 8) & 31;
    op.src1 = 1;
    op.src2 = 2;
    state.reg[1] = (uint32_t)(x >> 16);
    state.reg[2] = (uint32_t)(x >> 40) ^ (uint32_t)(x << 20);
    state.acc[0] = (x * 0x2545f4914f6cdd1dull) & 0xffffffffffull;
    arith_execute(&op, &state);
    if (arith_mac_stuck(&op, 0, (const int64_t[2]){0, 0}, &flags) != op.value || flags != op.flags)
      wrong++;
  }
  check("lane products add up to every MAC-class result", wrong, 0);
}

static void test_mac(void)
{
  start();
  set_reg(1, 0x8000);
  set_reg(2, 0x3000);
  BUNDLE(arith_imm(0, 0x17, 1, 0, 0x4000, 0, 0, 1), arith_imm(1, 0x17, 1, 0, 0x4000, 1, 0, 0));
  BUNDLE(arith_imm(0, 0x06, 1, 1, 0x2000, 0, 0, 1), arith_imm(1, 0x06, 1, 1, 0x2000, 1, 0, 0));
  BUNDLE(arith(2, 0x35, 4, 1, 1, 0, 0, 2, 3), arith(3, 0x35, 4, 1, 1, 0, 1, 2, 2));
  run(5);
  /* r1 = 0x40002000: re 0x2000, im 0x4000, re*re - im*im */
  check("cmacr", nd_model_get_acc(4), (0x2000ll * 0x2000 - 0x4000ll * 0x4000) & 0xffffffffffll);

  /* acc / 2^27 is -1.5 */
  BUNDLE(arith(0, 0x3c, 5, 4, 27, 10, 0, 0, 1), arith(1, 0x3c, 5, 4, 27, 10, 1, 0, 0));
  BUNDLE(arith(0, 0x3c, 6, 4, 27, 9, 0, 0, 1), arith(1, 0x3c, 6, 4, 27, 9, 1, 0, 0));
  run(2);
  check("extr convergent tie", nd_model_get_reg(5), 0xfffffffe);
  check("extr half-up tie", nd_model_get_reg(6), 0xffffffff);

  start();
  set_reg(1, 0x8000);
  BUNDLE(arith(0, 0x31, 2, 1, 1, 0, 0, 0, 1), arith(1, 0x31, 2, 1, 1, 0, 1, 0, 0));
  BUNDLE(branch(0x06, (3ull << 29) | 0x007));
  run(3);
  check("mul2q 0x8000 squared", nd_model_get_reg(2) & 0xffff, 0x7fff);
  check("mul2q saturation flag", nd_model_get_reg(3), 1);
}

static void test_split_pairs(void)
{
  start();
  set_reg(1, 5);
  BUNDLE(arith(0, 0x01, 1, 1, 1, 0, 0, 7, 1));
  BUNDLE(arith(2, 0x01, 2, 1, 0, 0, 0, 0, 3), arith(3, 0x01, 2, 1, 0, 0, 1, 0, 2));
  run(2);
  check("original leaves r1", nd_model_get_reg(1), 5);
  check("r1 unchecked", nd_model_get_unchecked(1), 1);
  check("consumer of unchecked r1 traps", run(1), ND_STEP_TRAP);
  check("schedule cause", nd_model_trap_cause(), 2);
  check("schedule tval", nd_model_trap_tval(), 1);

  start();
  set_reg(1, 5);
  BUNDLE(arith(0, 0x01, 1, 1, 1, 0, 0, 7, 1));
  BUNDLE(arith(1, 0x01, 1, 1, 1, 0, 1, 7, 0));
  run(3);
  check("in-place split pair", nd_model_get_reg(1), 10);
  check("entry freed", nd_model_get_csr(0x022), 0);

  start();
  BUNDLE(arith(1, 0x01, 1, 0, 0, 0, 1, 9, 0));
  check("duplicate of a free entry", run(1), ND_STEP_TRAP);
  check("free entry tval", nd_model_trap_tval(), 0x209);
}

static void test_faults(void)
{
  start();
  set_reg(1, 3);
  BUNDLE(arith(0, 0x01, 2, 1, 1, 0, 0, 0, 1), arith(1, 0x01, 2, 1, 1, 0, 1, 0, 0));
  nd_model_corrupt(12, 0);
  run(1);
  check("voted pair commits", run(1), ND_STEP_COMMIT);
  check("majority value", nd_model_get_reg(2), 6);
  check("faulty original marked", nd_model_get_csr(0x020), 0x1);
  check("no machine check", nd_model_machine_check(), 0);

  start();
  set_reg(1, 1);
  BUNDLE(branch(0x07, (1ull << 29) | 0x020));
  BUNDLE(arith(0, 0x01, 2, 1, 1, 0, 0, 0, 1), arith(1, 0x01, 2, 1, 1, 0, 1, 0, 0));
  nd_model_corrupt(18, 0);
  run(3);
  check("marked operator is ignored", nd_model_get_reg(2), 2);
  check("duplicate writes for marked original", nd_model_reg_wr_port(0), 1);

  start();
  set_reg(1, 0x11);
  BUNDLE(branch(0x07, (1ull << 29) | 0x020));
  BUNDLE(arith(0, 0x01, 2, 1, 1, 0, 0, 0, 1), arith(1, 0x01, 2, 1, 1, 0, 1, 0, 0));
  check("both members marked", run(3), ND_STEP_TRAP);
  check("both marked mcause", nd_model_trap_mcause(), 2);
}

static void test_load_store(void)
{
  start();
  BUNDLE(pseti(4, 0, 1, 0x20000), pseti(5, 2, 1, 0x20000));
  BUNDLE(pseti(4, 3, 1, 16));
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 12) | (1ull << 23));
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 12) | (1ull << 23));
  run(4);
  check("circular wrap", nd_model_get_ptr(0, 1), 0x20008);

  BUNDLE(lsu(4, 0x01, 2, 1, 2, 0, 2));
  check("misaligned load", run(1), ND_STEP_TRAP);
  check("misaligned cause", nd_model_trap_cause(), 3);
  check("misaligned tval", nd_model_trap_tval(), 0x2000a);

  start();
  nd_model_mem_write(0x20000, 0x1122334455667788ll, 0xff);
  set_reg(3, 0x55);
  BUNDLE(pseti(4, 0, 1, 0x20000));
  BUNDLE(lsu(4, 0x01, 2, 1, 0, 0, 1), lsu(5, 0x02, 3, 1, 0, 0, 1));
  run(3);
  check("load before same-bundle store", nd_model_get_reg(2), 0x77);
  check("store lands", nd_model_mem_read(0x20000), 0x1122334455665588ll);
  check("store strobe", nd_model_store_strb(0), 0x02);
}

static void test_control(void)
{
  start();
  BUNDLE(branch(0x05, (9ull << 16) | 3));
  set_reg(1, 1);
  BUNDLE(arith(0, 0x01, 2, 2, 1, 0, 0, 0, 1), arith(1, 0x01, 2, 2, 1, 0, 1, 0, 0));
  BUNDLE(branch(0x0a, 0));
  check("loop runs to halt", run(8), ND_STEP_HALT);
  check("loop count", nd_model_get_reg(2), 3);

  start();
  BUNDLE(branch(0x0b, 0x1234));
  check("trap instruction", run(1), ND_STEP_TRAP);
  check("trap epc is fall-through", nd_model_trap_epc(), 6);
  check("trap tval", nd_model_trap_tval(), 0x1234);
  check("trap depth", (nd_model_get_csr(0) >> 4) & 7, 1);

  start();
  BUNDLE(branch(0x0d, 0), branch(0x0d, 0));
  check("two B syllables", run(1), ND_STEP_TRAP);
  check("illegal cause", nd_model_trap_cause(), 1);
}

static void test_ordering(void)
{
  start();
  set_reg(1, 0x55);
  BUNDLE(arith_imm(0, 0x01, 1, 0, 7, 0, 0, 1), arith_imm(1, 0x01, 1, 0, 7, 1, 0, 0),
         branch(0x07, (1ull << 29) | 0x008));
  run(2);
  check("CSRW reads the register before its bundle", nd_model_get_csr(0x008), 0x55);

  start();
  BUNDLE(arith_imm(0, 0x01, 1, 0, 7, 0, 0, 1), arith_imm(1, 0x01, 1, 0, 7, 1, 0, 0),
         lsu(4, 0x05, 1, 0, 0, 0, 0));
  check("two writes of r1", run(1), ND_STEP_TRAP);
  check("two writes are illegal", nd_model_trap_cause(), 1);

  /* TRAP as the last bundle of a loop body */
  start();
  BUNDLE(branch(0x05, (6ull << 16) | 2));
  BUNDLE(branch(0x0d, 0));
  BUNDLE(branch(0x0b, 5));
  run(3);
  check("trap at loop end returns to the loop start", nd_model_trap_epc(), 6);
  check("trap keeps the loop decrement", nd_model_get_csr(0x012), 1);
}

static void test_fma(void)
{
  start();
  BUNDLE(arith_imm(0, 0x17, 1, 0, 0x3f80, 0, 0, 1), arith_imm(1, 0x17, 1, 0, 0x3f80, 1, 0, 0));
  BUNDLE(arith_imm(0, 0x17, 2, 0, 0x33c0, 0, 0, 1), arith_imm(1, 0x17, 2, 0, 0x33c0, 1, 0, 0));
  set_reg(4, 1);
  BUNDLE(arith(0, 0x1c, 3, 1, 2, 0, 0, 0, 2), arith(2, 0x1c, 3, 1, 2, 0, 1, 0, 0));
  BUNDLE(branch(0x06, (5ull << 29) | 0x007));
  BUNDLE(branch(0x07, (4ull << 29) | 0x009));
  BUNDLE(arith(1, 0x1c, 6, 1, 2, 7, 0, 0, 2), arith(2, 0x1c, 6, 1, 2, 7, 1, 0, 1));
  BUNDLE(branch(0x06, (7ull << 29) | 0x009));
  run(8);
  check("fadd rounds to nearest", nd_model_get_reg(3), 0x3f800001);
  check("fadd inexact flag", nd_model_get_reg(5), 0x08);
  check("dynamic mode from FRM", nd_model_get_reg(6), 0x3f800000);
  check("FRM reads back", nd_model_get_reg(7), 1);

  /* s1 * s2 - s3 with s3 the exact product: +0, or -0 under RDN */
  BUNDLE(arith(0, 0x19, 8, 1, 1, 0, 0, 0, 1) | (1ull << 13),
         arith(1, 0x19, 8, 1, 1, 0, 1, 0, 0) | (1ull << 13));
  BUNDLE(arith(0, 0x19, 9, 1, 1, 2, 0, 0, 1) | (1ull << 13),
         arith(1, 0x19, 9, 1, 1, 2, 1, 0, 0) | (1ull << 13));
  run(2);
  check("cancelled fmsub", nd_model_get_reg(8), 0);
  check("cancelled fmsub under RDN", nd_model_get_reg(9), 0x80000000);

  BUNDLE(arith(0, 0x1c, 3, 1, 2, 5, 0, 0, 1), arith(1, 0x1c, 3, 1, 2, 5, 1, 0, 0));
  check("rounding mode 5", run(1), ND_STEP_TRAP);
  check("rounding mode 5 is illegal", nd_model_trap_cause(), 1);

  /* a stuck flag bit counts only where the flag differs */
  start();
  BUNDLE(arith_imm(0, 0x17, 1, 0, 0x3f80, 0, 0, 1), arith_imm(1, 0x17, 1, 0, 0x3f80, 1, 0, 0));
  BUNDLE(arith_imm(0, 0x17, 2, 0, 0x33c0, 0, 0, 1), arith_imm(1, 0x17, 2, 0, 0x33c0, 1, 0, 0));
  run(2);
  nd_model_stuck_fma_flags(0, 0x08, 0x08);
  BUNDLE(arith(0, 0x1c, 3, 1, 2, 0, 0, 0, 1), arith(1, 0x1c, 3, 1, 2, 0, 1, 0, 0));
  run(1);
  check("inexact stuck at 1 under an inexact fadd", nd_model_get_csr(0x020), 0);
  BUNDLE(arith(0, 0x1c, 4, 1, 1, 0, 0, 0, 1), arith(1, 0x1c, 4, 1, 1, 0, 1, 0, 0));
  run(1);
  check("inexact stuck at 1 under an exact fadd", nd_model_get_csr(0x020), 0x8);
  check("exact fadd commits the majority", nd_model_get_reg(4), 0x40000000);

  start();
  BUNDLE(arith_imm(0, 0x1c, 3, 1, 2, 0, 0, 1), arith_imm(1, 0x1c, 3, 1, 2, 1, 0, 0));
  check("fma immediate", run(1), ND_STEP_TRAP);
  check("fma immediate is illegal", nd_model_trap_cause(), 1);

  start();
  BUNDLE(arith(2, 0x1e, 3, 1, 2, 0, 0, 0, 3), arith(3, 0x1e, 3, 1, 2, 0, 1, 0, 2));
  check("fma on A3", run(1), ND_STEP_TRAP);
  check("fma on A3 is illegal", nd_model_trap_cause(), 1);

  start();
  BUNDLE(arith(0, 0x1e, 3, 1, 2, 0, 0, 6, 3));
  check("fma partner on A3", run(1), ND_STEP_TRAP);
  check("fma partner on A3 is a schedule violation", nd_model_trap_cause(), 2);
  check("fma partner on A3 tval", nd_model_trap_tval(), 0x206);

  start();
  BUNDLE(arith(0, 0x1f, 3, 1, 2, 0, 0, 0, 1), arith(1, 0x1f, 3, 1, 2, 0, 1, 0, 0));
  check("opcode 0x1f", run(1), ND_STEP_TRAP);
  check("opcode 0x1f is illegal", nd_model_trap_cause(), 1);
}

static void test_memory_errors(void)
{
  start();
  nd_model_mem_write(0x20000, 0x1122334455667788ll, 0xff);
  nd_model_ecc_error(0x20000, 2);
  set_reg(3, 0x55);
  BUNDLE(pseti(4, 0, 1, 0x20000));
  BUNDLE(lsu(4, 0x02, 3, 1, 0, 0, 1));
  check("narrow store over a bad word commits", run(3), ND_STEP_COMMIT);
  check("narrow store leaves the bad word", nd_model_mem_read(0x20000), 0x1122334455667788ll);
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 0, 0));
  check("load of the bad word", run(1), ND_STEP_TRAP);
  check("load machine check", nd_model_trap_mcause(), 6);

  /* pointer file: P1, M2 and B1 bad, P3 corrected */
  start();
  nd_model_ptr_ecc_error(1, 2);
  nd_model_ptr_ecc_error(8 + 2, 2);
  nd_model_ptr_ecc_error(16 + 1, 2);
  nd_model_ptr_ecc_error(3, 1);
  check("pointer correction counted", nd_model_get_csr(0x040), 1);
  BUNDLE(pseti(4, 0, 2, 0x20010));
  BUNDLE(lsu(4, 0x01, 5, 2, 2, 0, 4));
  BUNDLE(lsu(5, 0x01, 6, 2, 2, 2, 0) | (2ull << 20));
  check("offset load leaves M2 alone", run(2), ND_STEP_COMMIT);
  check("post-modify load with a bad M2", run(1), ND_STEP_TRAP);
  check("bad M2 mcause", nd_model_trap_mcause(), 10);
  nd_model_reset();
  code_pc = 0;
  nd_model_ptr_ecc_error(16 + 1, 2);
  BUNDLE(pseti(4, 0, 1, 0x20040));
  BUNDLE(pseti(4, 3, 1, 0));
  BUNDLE(lsu(4, 0x01, 5, 1, 2, 1, 4) | (1ull << 23));
  check("circular update with L1 zero ignores B1", run(3), ND_STEP_COMMIT);
  nd_model_ptr_ecc_error(1, 2);
  BUNDLE(lsu(4, 0x01, 5, 1, 2, 0, 0));
  check("load through a bad P1", run(1), ND_STEP_TRAP);
  check("bad P1 mcause", nd_model_trap_mcause(), 10);
  nd_model_reset();
  code_pc = 0;
  nd_model_ptr_ecc_error(1, 2);
  BUNDLE(((uint64_t)5 << 44) | (5ull << 38) | (7ull << 32) | (1ull << 27));
  check("PGET of a bad P1", run(1), ND_STEP_TRAP);
  check("PGET mcause", nd_model_trap_mcause(), 10);
  nd_model_reset();
  code_pc = 0;
  nd_model_ptr_ecc_error(1, 2);
  BUNDLE(pseti(4, 0, 1, 0x20020));
  BUNDLE(lsu(4, 0x01, 5, 1, 2, 0, 0));
  check("PSETI repairs P1", run(2), ND_STEP_COMMIT);
  check("repaired P1 clean", nd_model_get_ptr_ecc(1), 0);

  start();
  BUNDLE(branch(0x0d, 0));
  nd_model_mcheck_at(0, 7);
  check("announced machine check", run(1), ND_STEP_TRAP);
  check("announced mcause", nd_model_trap_mcause(), 7);
  check("announced tval", nd_model_trap_tval(), 7);
}

/* VOTING */
/* selects a fault-log record through FLOGSEL, as a program would */
static uint32_t record_word(int index, int word)
{
  set_reg(60, index);
  BUNDLE(branch(0x07, (60ull << 29) | 0x02d));
  BUNDLE(branch(0x06, (61ull << 29) | (0x060u + (uint32_t)word)));
  run(3);
  return nd_model_get_reg(61);
}

static void pair_add(int orig, int dup, int dst)
{
  BUNDLE(arith(orig, 0x01, dst, 1, 1, 0, 0, 0, dup), arith(dup, 0x01, dst, 1, 1, 0, 1, 0, orig));
}

static void test_voting(void)
{
  /* a flip on the duplicate marks it, and the original writes */
  start();
  set_reg(1, 3);
  pair_add(0, 1, 2);
  nd_model_corrupt(12, 1);
  run(2);
  check("vote value", nd_model_get_reg(2), 6);
  check("vote marks A1 ALU", nd_model_get_csr(0x020), 0x10);
  check("written on the port of its own marks", nd_model_reg_wr_port(0), 1);
  check("bucket charged", nd_model_get_csr(0x029), 8);
  check("not permanent", nd_model_get_csr(0x021), 0);
  check("fault counter", nd_model_get_csr(0x054), 1);
  check("one record", nd_model_get_csr(0x02c), 0x001);
  check("records for the testbench", nd_model_vote_records(), 1);
  check("record pc", record_word(0, 1), 12);
  check("record fields", record_word(0, 2), 1 | (0 << 4) | (0 << 8) | (0 << 12) | (1 << 16) | (2 << 20));
  check("record original value", record_word(0, 3), 6);
  check("record third value", record_word(0, 5), 6);
  check("faulty value not predicted", nd_model_volatile_mask(), 0xffffffff);
  record_word(0, 3);
  check("healthy value predicted", nd_model_volatile_reg(), -1);

  /* eight agreeing compares clear the mark, and a second vote is permanent */
  start();
  set_reg(1, 3);
  pair_add(2, 0, 2);
  nd_model_corrupt(12, 0);
  run(2);
  check("A0 marked", nd_model_get_csr(0x020), 0x1);
  for (int i = 0; i < 7; i++)
    pair_add(0, 3, 3);
  run(7);
  check("mark kept after seven agreements", nd_model_get_csr(0x020), 0x1);
  pair_add(0, 3, 3);
  run(1);
  check("mark cleared after eight", nd_model_get_csr(0x020), 0);
  pair_add(0, 3, 4);
  nd_model_corrupt(code_pc - 12, 0);
  run(1);
  check("second vote marks", nd_model_get_csr(0x020), 0x1);
  check("second vote permanent", nd_model_get_csr(0x021), 0x1);
  check("bucket after two votes", nd_model_get_csr(0x028), 16);
  for (int i = 0; i < 10; i++)
    pair_add(0, 3, 3);
  run(10);
  check("permanent mark stays", nd_model_get_csr(0x020), 0x1);

  /* a disagreeing compare restarts the run */
  start();
  set_reg(1, 3);
  pair_add(0, 1, 2);
  nd_model_corrupt(12, 0);
  run(2);
  for (int i = 0; i < 5; i++)
    pair_add(0, 2, 3);
  run(5);
  pair_add(0, 2, 3);
  nd_model_corrupt(code_pc - 12, 0);
  run(1);
  for (int i = 0; i < 7; i++)
    pair_add(0, 2, 3);
  run(7);
  check("run restarted", nd_model_get_csr(0x020), 0x1);
  pair_add(0, 2, 3);
  run(1);
  check("cleared after a fresh run", nd_model_get_csr(0x020), 0);

  /* the bundle right after the clear sees A1 unmarked, beside a retired A3 */
  for (int partner = 0; partner < 2; partner++) {
    start();
    set_reg(1, 3);
    set_reg(5, 0x1000);
    BUNDLE(branch(0x07, (5ull << 29) | 0x020));
    uint32_t pc = code_pc;
    pair_add(1, 0, 2);
    nd_model_corrupt(pc, 1);
    run(4);
    check("A1 marked beside A3", nd_model_get_csr(0x020), 0x1010);
    for (int i = 0; i < 8; i++)
      pair_add(1, 0, 3);
    run(8);
    check("A1 cleared, A3 kept", nd_model_get_csr(0x020), 0x1000);
    if (partner == 0) {
      pair_add(1, 3, 4);
      check("pair with the retired A3 commits", run(1), ND_STEP_COMMIT);
      check("cleared original writes", nd_model_reg_wr_port(0), 1);
    } else {
      pair_add(0, 1, 4);
      check("pair after the clear commits", run(1), ND_STEP_COMMIT);
      check("cleared duplicate writes", nd_model_reg_wr_port(0), 1);
    }
    check("written value", nd_model_get_reg(4), 6);
  }

  /* A3 marked by ground command, A0 and A2 stuck: all three differ */
  start();
  set_reg(1, 3);
  set_reg(5, 0x1000);
  BUNDLE(branch(0x07, (5ull << 29) | 0x020));
  pair_add(0, 1, 2);
  run(3);
  nd_model_corrupt_unit(0, 0, 1);
  nd_model_corrupt_unit(2, 0, 1);
  check("no majority traps", run(1), ND_STEP_TRAP);
  check("no majority mcause", nd_model_trap_mcause(), 11);
  check("no majority record", nd_model_get_csr(0x02c), 0x001);
  check("nothing marked", nd_model_get_csr(0x020), 0x1000);
  check("ground command is permanent", nd_model_get_csr(0x021), 0x1000);

  /* A2 and A3 marked: a flip is a transient, a stuck-at a mismatch */
  start();
  set_reg(1, 3);
  set_reg(5, 0x1100);
  BUNDLE(branch(0x07, (5ull << 29) | 0x020));
  pair_add(0, 1, 2);
  nd_model_corrupt(code_pc - 12, 0);
  run(4);
  check("transient commits", nd_model_get_reg(2), 6);
  check("transient marks nothing", nd_model_get_csr(0x020), 0x1100);
  check("transient charges nothing", nd_model_get_csr(0x028), 0);
  check("transient counts nothing", nd_model_get_csr(0x050), 0);
  check("transient record", record_word(0, 2), 7 | (2 << 8) | (0 << 12) | (1 << 16) | (7 << 20));
  pair_add(0, 1, 3);
  nd_model_corrupt_unit(0, 0, 1);
  check("stuck without third traps", run(1), ND_STEP_TRAP);
  check("stuck without third mcause", nd_model_trap_mcause(), 1);

  /* a stuck value equal to the right result does no harm */
  start();
  set_reg(1, 3);
  run(1);
  nd_model_corrupt_unit(0, 0, 1);
  nd_model_stuck_value(0, 0, 6);
  pair_add(0, 1, 2);
  run(1);
  check("harmless stuck-at", nd_model_get_csr(0x020), 0);
  set_reg(7, 9);
  run(1);
  check("harmful stuck-at", nd_model_get_csr(0x020), 0x1);

  /* one bit held at zero is wrong only where the right result has it set */
  start();
  set_reg(1, 3);
  run(1);
  nd_model_corrupt_unit(0, 0, 1);
  nd_model_stuck_bits(0, 0, 0x10, 0);
  pair_add(0, 1, 2);
  run(1);
  check("held bit that agrees", nd_model_get_csr(0x020), 0);
  set_reg(3, 0x10);
  run(1);
  check("held bit that differs", nd_model_get_csr(0x020), 0x1);
  check("majority under a held bit", nd_model_get_reg(3), 0x10);

  /* a stuck lane counts only where it changes the result or the flag */
  start();
  BUNDLE(arith_imm(0, 0x17, 1, 0, 0x8000, 0, 0, 1), arith_imm(1, 0x17, 1, 0, 0x8000, 1, 0, 0));
  set_reg(2, 3);
  set_reg(3, 0x8000);
  run(3);
  nd_model_corrupt_unit(0, 2, 1);
  nd_model_stuck_value(0, 2, 5);
  BUNDLE(arith(0, 0x37, 0, 1, 1, 8, 0, 0, 1), arith(1, 0x37, 0, 1, 1, 8, 1, 0, 0));
  run(1);
  check("stuck lane under a saturated mac32", nd_model_get_acc(0), 0x7fffffffffll);
  check("saturated mac32 hides the lane", nd_model_get_csr(0x020), 0);
  BUNDLE(arith(0, 0x31, 4, 2, 2, 0, 0, 0, 1), arith(1, 0x31, 4, 2, 2, 0, 1, 0, 0));
  run(1);
  check("mul2q lane product 9 under a stuck 5", nd_model_get_csr(0x020), 0);
  BUNDLE(arith(0, 0x31, 4, 3, 3, 0, 0, 0, 1), arith(1, 0x31, 4, 3, 3, 0, 1, 0, 0));
  run(1);
  check("q15 of a stuck 5 differs from 0x8000 squared", nd_model_get_csr(0x020), 0x4);
  start();
  BUNDLE(arith_imm(0, 0x17, 2, 0, 0x1, 0, 0, 1), arith_imm(1, 0x17, 2, 0, 0x1, 1, 0, 0));
  run(1);
  nd_model_corrupt_unit(0, 3, 1);
  nd_model_stuck_value(0, 3, 1);
  BUNDLE(arith(0, 0x30, 4, 2, 2, 0, 0, 0, 1), arith(1, 0x30, 4, 2, 2, 0, 1, 0, 0));
  run(1);
  check("mul leaves lane 1 out", nd_model_get_csr(0x020), 0);
  BUNDLE(arith(0, 0x34, 1, 2, 2, 8, 0, 0, 1), arith(1, 0x34, 1, 2, 2, 8, 1, 0, 0));
  run(1);
  check("mac2s with lane 1 stuck at its own product", nd_model_get_csr(0x020), 0);
  check("mac2s sum", nd_model_get_acc(1), 1);
  BUNDLE(arith(0, 0x37, 2, 2, 2, 8, 0, 0, 1), arith(1, 0x37, 2, 2, 2, 8, 1, 0, 0));
  run(1);
  check("mac32 lane 1 differs in its first pass", nd_model_get_csr(0x020), 0x4);

  /* leak: one unit per period, a write clears the bucket */
  start();
  set_reg(1, 3);
  set_reg(5, 100);
  BUNDLE(branch(0x07, (5ull << 29) | 0x024));
  nd_model_set_cycle(0);
  run(3);
  pair_add(0, 1, 2);
  nd_model_corrupt(code_pc - 12, 0);
  nd_model_set_cycle(50);
  run(1);
  check("charged", nd_model_get_csr(0x028), 8);
  nd_model_set_cycle(360);
  check("three leaks", nd_model_get_csr(0x028), 5);
  check("far from a tick", nd_model_vote_warnings(), 0);
  nd_model_set_cycle(398);
  nd_model_get_csr(0x028);
  check("near a tick", nd_model_vote_warnings(), 1);
  BUNDLE(branch(0x07, (0ull << 29) | 0x020));
  run(1);
  check("ground command clears the bucket", nd_model_get_csr(0x028), 0);
  check("and the mark", nd_model_get_csr(0x020), 0);
}

static uint64_t csrw(int csr, int reg) { return branch(0x07, ((uint64_t)reg << 29) | (uint64_t)csr); }

static void test_interrupts(void)
{
  start();
  set_reg(1, 0xf);
  set_reg(2, 0x3530);
  set_reg(3, 0x103);
  set_reg(4, 0x200);
  BUNDLE(csrw(0x070, 1));
  BUNDLE(csrw(0x072, 2));
  BUNDLE(csrw(0x003, 4));
  BUNDLE(csrw(0x000, 3));
  BUNDLE(branch(0x0d, 0));
  run(8);
  check("priority 0 never interrupts", nd_model_irq_pick(0x1), -1);
  check("priority above the level", nd_model_irq_pick(0x2), 1);
  check("highest priority wins", nd_model_irq_pick(0xe), 2);
  check("equal priorities, lowest source", nd_model_irq_pick(0xa), 1);
  check("disabled source", nd_model_irq_pick(0x10), -1);

  nd_model_irq_take(2, 0);
  check("interrupt step", run(1), ND_STEP_TRAP);
  check("interrupt cause", nd_model_trap_cause(), 9);
  check("interrupt tval", nd_model_trap_tval(), 2);
  check("interrupt epc", nd_model_trap_epc(), 72);
  check("status after entry", nd_model_get_csr(0x000), 0x511);
  check("estatus after entry", nd_model_get_csr(0x005), 0x103);
  check("active source", nd_model_get_csr(0x07c), 0x4);
  check("no request with interrupts disabled", nd_model_irq_pick(0x2), -1);

  code_pc = 0x200;
  BUNDLE(branch(0x08, 0));
  check("return", run(1), ND_STEP_COMMIT);
  check("status after return", nd_model_get_csr(0x000), 0x103);
  check("active cleared", nd_model_get_csr(0x07c), 0);
  check("interrupted bundle runs again", nd_model_next_pc(), 72);
  check("level 1 blocks priority 1", nd_model_irq_pick(0x2) == 1, 1);

  /* a machine check of the bundle itself wins (a mismatch is voted) */
  nd_model_mcheck_at(72, 7);
  code_pc = 72;
  BUNDLE(arith(0, 0x01, 2, 1, 1, 0, 0, 0, 1), arith(1, 0x01, 2, 1, 1, 0, 1, 0, 0));
  nd_model_irq_take(2, 0);
  run(1);
  check("machine check beats the interrupt", nd_model_trap_cause(), 6);
}

/* A value wider than the immediate goes through M7. */
static void set_wide(int reg, uint32_t value)
{
  BUNDLE(pseti(4, 1, 7, value));
  BUNDLE((4ull << 44) | (5ull << 38) | ((uint64_t)reg << 32) | (1ull << 30) | (7ull << 27));
}

static void test_protection(void)
{
  start();
  set_wide(1, 0x20000);
  set_wide(2, 0x20020);
  set_reg(3, 0x91);
  set_reg(4, 1);
  set_reg(6, 0x400);
  set_reg(7, 0x90);
  BUNDLE(csrw(0x080, 1));
  BUNDLE(csrw(0x081, 2));
  BUNDLE(csrw(0x082, 3));
  BUNDLE(csrw(0x084, 6));
  BUNDLE(csrw(0x085, 6));
  BUNDLE(csrw(0x086, 7));
  BUNDLE(csrw(0x083, 4));
  BUNDLE(pseti(4, 0, 1, 0x20038), pseti(5, 0, 2, 0x20040));
  run(16);
  uint32_t here = code_pc;
  BUNDLE(lsu(4, 0x01, 8, 1, 3, 0, 0), lsu(5, 0x02, 6, 2, 3, 0, 0));
  check("read-only region allows the load", run(1), ND_STEP_COMMIT);
  BUNDLE(lsu(4, 0x02, 5, 1, 2, 0, 4));
  check("store to a read-only region", run(1), ND_STEP_TRAP);
  check("store access cause", nd_model_trap_cause(), 4);
  check("store access tval", nd_model_trap_tval(), 0x2003c);
  check("store access epc", nd_model_trap_epc(), here + 12);

  /* a bundle from an executable line into one that is not */
  start();
  set_reg(6, 0x400);
  set_reg(7, 0x90);
  set_reg(4, 1);
  BUNDLE(csrw(0x080, 6));
  BUNDLE(csrw(0x081, 6));
  BUNDLE(csrw(0x082, 7));
  BUNDLE(csrw(0x083, 4));
  BUNDLE(branch(0x01, (uint64_t)((0x3fa - code_pc) / 2)));
  code_pc = 0x3fa;
  BUNDLE(branch(0x0d, 0), lsu(4, 0x06, 0, 0, 0, 0, 0));
  run(8);
  check("bundle into a line without execute", run(1), ND_STEP_TRAP);
  check("fetch access cause", nd_model_trap_cause(), 8);
  check("fetch access tval", nd_model_trap_tval(), 0x3fa);
}

static unsigned int apb_read(unsigned int addr, int *error)
{
  unsigned int value, mask;
  *error = nd_model_dbg_read(addr, &value, &mask);
  return value & mask;
}

static void test_debug(void)
{
  int error;

  /* reset state, HALT before fetch enable, resume */
  start();
  set_reg(1, 5);
  set_reg(2, 6);
  BUNDLE(branch(0x0a, 0));
  nd_model_fetch_enable(0);
  nd_model_reset();
  check("reset state halted", nd_model_halted(), 1);
  check("reset reason", apb_read(0x004, &error) & 0x71, 0x01);
  check("DCTRL.HALT in reset state", nd_model_dbg_write(0x000, 1), 0);
  nd_model_fetch_enable(1);
  check("fetch enable ignored after HALT", nd_model_halted(), 1);
  check("reason request", apb_read(0x004, &error) & 0x71, 0x21);
  check("two commands", nd_model_dbg_write(0x000, 3), 1);
  check("register write", nd_model_dbg_write(0x40c, 0x77), 0);
  check("r0 ignores writes", nd_model_dbg_write(0x400, 0x77), 0);
  check("r0 reads zero", apb_read(0x400, &error), 0);
  check("acc high part", nd_model_dbg_write(0x50c, 0x1ab), 0);
  check("acc high reads 8 bits", apb_read(0x50c, &error), 0xab);
  check("pointer M3", nd_model_dbg_write(0x580 + 32 + 12, 0x1234), 0);
  check("pointer M3 value", nd_model_get_ptr(1, 3), 0x1234);
  check("undefined CSR", nd_model_dbg_write(0x800 + 4 * 0x07e, 1), 1);
  check("read-only CSR", nd_model_dbg_write(0x800 + 4 * 0x006, 1), 1);
  check("CSR write", nd_model_dbg_write(0x800 + 4 * 0x008, 0xabc), 0);
  check("CSR read", apb_read(0x800 + 4 * 0x008, &error), 0xabc);
  check("resume", nd_model_dbg_write(0x000, 2), 0);
  check("resume while running", nd_model_dbg_write(0x000, 2), 1);
  check("register while running", nd_model_dbg_read(0x404, &(unsigned int){0}, &(unsigned int){0}), 1);
  check("first bundle", run(1), ND_STEP_COMMIT);
  check("register kept", nd_model_get_reg(3), 0x77);

  /* breakpoint, skipped once after resume */
  start();
  set_reg(1, 1);
  set_reg(1, 2);
  set_reg(1, 3);
  BUNDLE(branch(0x0a, 0));
  nd_model_dbg_write(0x044, 12 | 1);
  check("runs to the breakpoint", run(3), ND_STEP_DEBUG);
  check("expected reason", nd_model_dbg_expected(), ND_HALT_BREAK);
  check("halt taken", nd_model_dbg_halt(12), ND_HALT_BREAK);
  check("DSTATUS breakpoint", apb_read(0x004, &error) & 0x3f71, 0x0241);
  check("DPC", apb_read(0x008, &error), 12);
  nd_model_dbg_write(0x000, 4);
  check("stepped bundle ignores the breakpoint", run(1), ND_STEP_COMMIT);
  check("step halt due", run(1), ND_STEP_DEBUG);
  check("step halt", nd_model_dbg_halt(24), ND_HALT_STEP);
  nd_model_dbg_write(0x000, 2);
  check("HALT bundle", run(2), ND_STEP_HALT);
  check("reason HALT", apb_read(0x004, &error) & 0x71, 0x11);

  /* a breakpoint written while the core runs may catch the bundles in
   * flight or not, so neither is predicted */
  start();
  set_reg(1, 1);
  set_reg(1, 2);
  set_reg(1, 3);
  BUNDLE(branch(0x0a, 0));
  nd_model_dbg_running_write();
  nd_model_dbg_write(0x044, 12 | 1);
  check("running write, bundle in flight runs on", run(2), ND_STEP_COMMIT);
  start();
  set_reg(1, 1);
  set_reg(1, 2);
  set_reg(1, 3);
  BUNDLE(branch(0x0a, 0));
  nd_model_dbg_running_write();
  nd_model_dbg_write(0x044, 12 | 1);
  run(1);
  check("running write, bundle in flight halts", nd_model_dbg_halt(12), ND_HALT_BREAK);
  check("reason and hits not compared", apb_read(0x004, &error) & 0x3f71, 0x0001);

  /* watchpoint on a store of L1 */
  start();
  set_reg(3, 0x55);
  BUNDLE(pseti(4, 0, 1, 0x20100));
  BUNDLE(lsu(4, 0x01, 2, 1, 0, 0, 1), lsu(5, 0x02, 3, 1, 0, 0, 9));
  BUNDLE(branch(0x0a, 0));
  nd_model_dbg_write(0x070, 0x20108);
  nd_model_dbg_write(0x074, 0xfffffff8);
  nd_model_dbg_write(0x078, 2);
  check("runs to the watchpoint", run(3), ND_STEP_DEBUG);
  check("watch reason", nd_model_dbg_halt(18), ND_HALT_WATCH);
  check("watch hit bit", apb_read(0x004, &error) & 0x3f71, 0x2051);
  nd_model_dbg_write(0x000, 2);
  check("watched store commits", run(1), ND_STEP_COMMIT);
  check("watched store lands", (nd_model_mem_read(0x20108) >> 8) & 0xff, 0x55);

  /* request halt, ground command, soft reset */
  start();
  set_reg(1, 1);
  set_reg(2, 2);
  BUNDLE(branch(0x0a, 0));
  check("no halt without a request", nd_model_dbg_halt(0), -1);
  nd_model_dbg_write(0x000, 1);
  check("ground while running", nd_model_dbg_write(0x280, 0x100), 0);
  check("second ground waits", nd_model_dbg_write(0x280, 0x102), 1);
  run(1);
  check("ground on the trace", nd_model_dbg_ground(), 0);
  check("ground retired A0 ALU", nd_model_get_csr(0x021), 1);
  check("request halt", nd_model_dbg_halt(12), ND_HALT_REQUEST);
  nd_model_dbg_write(0x280, 0x000);
  check("ground clears at once when halted", nd_model_get_csr(0x020), 0);
  nd_model_dbg_write(0x800 + 4 * 0x020, 0x10);
  check("FAULTVEC write while halted", apb_read(0x200, &error), 0x10);
  nd_model_dbg_write(0x000, 8);
  check("soft reset keeps FAULTVEC", nd_model_get_csr(0x020), 0x10);
  check("soft reset clears registers", nd_model_get_reg(1), 0);
  check("soft reset restarts at 0", nd_model_next_pc(), 0);
  check("fetch enable restarts", nd_model_halted(), 0);

  /* a stepped TRAP halts before the handler */
  start();
  set_reg(1, 0x40);
  BUNDLE(branch(0x07, (1ull << 29) | 0x003));
  BUNDLE(branch(0x0b, 7));
  BUNDLE(branch(0x0a, 0));
  run(2);
  nd_model_dbg_write(0x000, 1);
  check("request at the TRAP", nd_model_dbg_halt(18), ND_HALT_REQUEST);
  nd_model_dbg_write(0x000, 4);
  check("stepped TRAP", run(1), ND_STEP_TRAP);
  check("step halt at TVEC", nd_model_dbg_halt(0x40), ND_HALT_STEP);
  check("DPC is TVEC", apb_read(0x008, &error), 0x40);
  check("trap entered", nd_model_get_csr(0x002), 7);

  /* a stepped voted bundle halts after it with no hits */
  start();
  set_reg(1, 5);
  set_reg(2, 6);
  BUNDLE(branch(0x0a, 0));
  nd_model_corrupt(12, 0);
  nd_model_dbg_write(0x040, 24 | 1);
  run(1);
  nd_model_dbg_write(0x000, 1);
  check("request before the voted bundle", nd_model_dbg_halt(12), ND_HALT_REQUEST);
  nd_model_dbg_write(0x000, 4);
  check("voted bundle commits", run(1), ND_STEP_COMMIT);
  check("voted", nd_model_vote_records(), 1);
  check("step halt after the vote", nd_model_dbg_halt(24), ND_HALT_STEP);
  check("no hits after a vote", apb_read(0x004, &error) & 0x3f71, 0x0031);

  /* TCM window */
  check("TCM address", nd_model_dbg_write(0x100, 0x20010), 0);
  check("TCM write", nd_model_dbg_write(0x104, 0xcafef00d), 0);
  check("TCM word", nd_model_mem_read(0x20010) & 0xffffffff, 0xcafef00d);
  check("TCM address moves on", apb_read(0x100, &error), 0x20014);
  nd_model_dbg_write(0x100, 0x10000);
  apb_read(0x104, &error);
  check("TCM hole", error, 1);
}

/* THIRD LOAD-STORE SLOT */
#define L2 7

static uint64_t csrr(int reg, int csr) { return branch(0x06, ((uint64_t)reg << 29) | (uint64_t)csr); }

static void test_third_slot(void)
{
  /* L2 loads, stores and updates pointers like L0 and L1 */
  start();
  nd_model_mem_write(0x20100, 0x1122334455667788ll, 0xff);
  set_reg(3, 0x99);
  BUNDLE(pseti(L2, 0, 2, 0x20100));
  BUNDLE(lsu(L2, 0x01, 4, 2, 3, 1, 8));
  check("L2 load commits", run(3), ND_STEP_COMMIT);
  check("L2 load low word", nd_model_get_reg(4), 0x55667788);
  check("L2 load high word", nd_model_get_reg(5), 0x11223344);
  check("L2 low port", nd_model_reg_wr_port(0), 8);
  check("L2 high port", nd_model_reg_wr_port(1), 9);
  check("L2 pointer port", nd_model_ptr_wr_port(0), 2);
  check("L2 post-increment", nd_model_get_ptr(0, 2), 0x20108);
  BUNDLE(lsu(L2, 0x02, 3, 2, 0, 0, -8));
  run(1);
  check("L2 store port", nd_model_store_port(0), 2);
  check("L2 store lands", nd_model_mem_read(0x20100), 0x1122334455667799ll);
  BUNDLE(csrr(6, 0x008));
  run(1);
  check("B writes on port 10", nd_model_reg_wr_port(0), 10);

  /* three stores to one byte: the highest slot's byte is kept */
  start();
  nd_model_mem_write(0x20200, 0, 0xff);
  set_reg(1, 0x11);
  set_reg(2, 0x22);
  set_reg(3, 0x33);
  BUNDLE(pseti(4, 0, 1, 0x20200), pseti(5, 0, 2, 0x20200), pseti(L2, 0, 3, 0x20200));
  BUNDLE(lsu(4, 0x02, 1, 1, 0, 0, 1), lsu(5, 0x02, 2, 2, 0, 0, 1), lsu(L2, 0x02, 3, 3, 0, 0, 1));
  run(5);
  check("three stores", nd_model_store_count(), 3);
  check("L2 byte kept", nd_model_mem_read(0x20200), 0x3300);
  BUNDLE(lsu(L2, 0x02, 3, 3, 0, 0, 2), lsu(4, 0x02, 1, 1, 1, 0, 2));
  run(1);
  check("L2 byte over an L0 halfword", nd_model_mem_read(0x20200), 0x00333300);
  BUNDLE(lsu(5, 0x02, 2, 2, 0, 0, 3), lsu(4, 0x02, 1, 1, 1, 0, 2));
  run(1);
  check("L1 byte over an L0 halfword", nd_model_mem_read(0x20200), 0x22113300);

  /* a load in L2 reads the value from before a store of L0 */
  BUNDLE(lsu(4, 0x02, 1, 1, 0, 0, 1), lsu(L2, 0x01, 7, 3, 0, 0, 1));
  run(1);
  check("L2 load before same-bundle store", nd_model_get_reg(7), 0x33);
  check("L0 store after it", nd_model_mem_read(0x20200) & 0xff00, 0x1100);

  /* two pointer writes of one register, in any two of the slots */
  start();
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4), pseti(L2, 0, 1, 0x20000));
  check("L0 and L2 clash", run(1), ND_STEP_TRAP);
  check("L0 and L2 clash cause", nd_model_trap_cause(), 1);
  start();
  BUNDLE(pseti(5, 1, 3, 4), pseti(L2, 1, 3, 8));
  check("L1 and L2 clash", run(1), ND_STEP_TRAP);
  check("L1 and L2 clash cause", nd_model_trap_cause(), 1);
  start();
  BUNDLE(pseti(4, 1, 3, 4), pseti(5, 1, 4, 8), pseti(L2, 0, 3, 0x20000));
  check("three different pointers", run(1), ND_STEP_COMMIT);
  check("three pointer writes", nd_model_ptr_wr_count(), 3);
  check("pointer write of L2", nd_model_get_ptr(0, 3), 0x20000);

  /* more than one external access */
  start();
  BUNDLE(pseti(4, 0, 1, 0x80000000u), pseti(5, 0, 2, 0x80000010u), pseti(L2, 0, 3, 0x80000020u));
  BUNDLE(lsu(4, 0x01, 4, 1, 2, 0, 0), lsu(5, 0x01, 5, 2, 2, 0, 0), lsu(L2, 0x01, 6, 3, 2, 0, 0));
  check("three external loads", run(2), ND_STEP_TRAP);
  check("three external cause", nd_model_trap_cause(), 4);
  check("three external tval", nd_model_trap_tval(), 0x80000000u);
  BUNDLE(lsu(5, 0x01, 5, 2, 2, 0, 0), lsu(L2, 0x02, 6, 3, 2, 0, 0));
  nd_state.pc = code_pc - 12;
  check("L1 and L2 external", run(1), ND_STEP_TRAP);
  check("L1 and L2 external tval", nd_model_trap_tval(), 0x80000010u);
  BUNDLE(lsu(L2, 0x01, 6, 3, 2, 0, 0));
  nd_state.pc = code_pc - 6;
  check("one external access in L2", run(1), ND_STEP_COMMIT);

  /* code 7 was illegal in 1.0 and is L2 now */
  start();
  BUNDLE(lsu(L2, 0x06, 0, 0, 0, 0, 0));
  check("LNOP in L2", run(1), ND_STEP_COMMIT);
  BUNDLE(lsu(L2, 0x06, 0, 0, 0, 0, 0), lsu(L2, 0x06, 0, 0, 0, 0, 0));
  check("two syllables for L2", run(1), ND_STEP_TRAP);
}

/* GENERATOR VOTES */
#define FAULTVEC 0x020
#define FAULTPERM 0x021
#define FLOGSTAT 0x02c
#define LSBUCKET(l) (0x025 + (l))
#define GENCOUNT(k) (0x0a0 + (k))
#define GEN_BIT(k) (1u << (16 + (k)))

static uint32_t gen_record(int gen_marked, int outcome, int l, int third)
{
  int chk = 2 * (l == 2 ? 0 : l + 1) + 1;
  return (uint32_t)gen_marked | ((uint32_t)outcome << 8) | ((uint32_t)(2 * l) << 12) |
         ((uint32_t)chk << 16) | ((uint32_t)third << 20) | (1u << 24);
}

/* p1 at 0x20000, then an LD with post-increment in the given slot */
static uint32_t gen_program(int slot)
{
  start();
  nd_model_mem_write(0x20000, 0x0102030405060708ll, 0xff);
  BUNDLE(pseti(4, 0, 1, 0x20000));
  run(1);
  uint32_t pc = code_pc;
  if (slot >= 0)
    BUNDLE(lsu(slot, 0x01, 2, 1, 2, 1, 4));
  return pc;
}

static void set_faultvec(uint32_t value)
{
  set_reg(9, (int)(value >> 12));
  BUNDLE(arith_imm(0, 0x20, 9, 9, 12, 0, 0, 1), arith_imm(1, 0x20, 9, 9, 12, 1, 0, 0));
  BUNDLE(csrw(FAULTVEC, 9));
  run(3);
}

static void test_generators(void)
{
  /* a flip of the AGU of L0: the AGU of L2 is the third and agrees with the checker in L1 */
  uint32_t pc = gen_program(4);
  nd_model_gen_flip(pc, 0, 0x10);
  check("voted bundle commits", run(1), ND_STEP_COMMIT);
  check("commits once from its replay", nd_model_get_ptr(0, 1), 0x20004);
  check("load of the right address", nd_model_get_reg(2), 0x05060708);
  check("AGU of L0 marked", nd_model_get_csr(FAULTVEC), GEN_BIT(0));
  check("not permanent", nd_model_get_csr(FAULTPERM), 0);
  check("LSBUCKET0", nd_model_get_csr(LSBUCKET(0)), 8);
  check("GENCOUNT0", nd_model_get_csr(GENCOUNT(0)), 1);
  check("no other count", nd_model_get_csr(GENCOUNT(3)), 0);
  check("one record", nd_model_vote_records(), 1);
  check("record fields", record_word(0, 2), gen_record(0, 0, 0, 4));
  check("record pc", record_word(0, 1), pc);
  check("record AGU address", record_word(0, 3), 0x20010);
  check("record checker address", record_word(0, 4), 0x20000);
  check("record third address", record_word(0, 5), 0x20000);
  check("record word 6", record_word(0, 6), 0);
  check("record AGU pointer", record_word(0, 8), 0x20004);
  check("record third pointer", record_word(0, 10), 0x20004);

  /* the marked AGU is left out, and agreeing compares clear it */
  for (int i = 0; i < 6; i++)
    BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  run(6);
  check("mark kept after the replay and six agreements", nd_model_get_csr(FAULTVEC), GEN_BIT(0));
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  run(1);
  check("mark cleared after the replay and seven", nd_model_get_csr(FAULTVEC), 0);
  check("bucket stays", nd_model_get_csr(LSBUCKET(0)), 8);

  /* a second vote of the same generator makes it permanent */
  pc = code_pc;
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  nd_model_gen_flip(pc, 0, 0x10);
  run(1);
  check("second vote permanent", nd_model_get_csr(FAULTPERM), GEN_BIT(0));
  check("two marks counted", nd_model_get_csr(GENCOUNT(0)), 2);
  int error;
  check("APB LSBUCKET0", apb_read(0x220, &error), 16);
  check("APB GENCOUNT0", apb_read(0x2c0, &error), 2);
  check("APB record 0 pointer word 8", apb_read(0xd00, &error), 0x20004);
  check("APB record 0 pointer word 9", apb_read(0xd04, &error), 0x20004);
  check("APB record 1 pointer word 8", apb_read(0xd10, &error), 0x20024);
  check("APB record 1 pointer word 10", apb_read(0xd18, &error), 0x20024);
  check("APB record 1 fields", apb_read(0xe08 + 32, &error), gen_record(0, 1, 0, 4));
  check("APB record 1 AGU address", apb_read(0xe0c + 32, &error), 0x20030);

  /* a stuck checker of L2 (generating L1's access) is outvoted by the AGU of L0 */
  pc = gen_program(5);
  nd_model_gen_stuck_bits(5, 0x4, 0x4);
  check("stuck checker voted", run(1), ND_STEP_COMMIT);
  check("checker of L2 marked", nd_model_get_csr(FAULTVEC), GEN_BIT(5));
  check("LSBUCKET2 checker byte", nd_model_get_csr(LSBUCKET(2)), 8 << 8);
  check("GENCOUNT5", nd_model_get_csr(GENCOUNT(5)), 1);
  check("record of L1", record_word(0, 2), gen_record(5, 0, 1, 0));
  check("right address used", nd_model_get_ptr(0, 1), 0x20004);
  BUNDLE(lsu(5, 0x01, 2, 1, 2, 1, 4));
  int records = nd_model_vote_records();
  run(1);
  check("marked checker not voted again", nd_model_vote_records(), records);
  check("its access uses the AGU", nd_model_get_ptr(0, 1), 0x20008);

  /* the checker takes over from a marked AGU, and its own fault goes to memory */
  gen_program(-1);
  set_faultvec(GEN_BIT(4));
  BUNDLE(lsu(L2, 0x01, 2, 1, 2, 1, 4));
  nd_model_gen_stuck_bits(1, 0x4, 0x4);
  run(1);
  check("marked AGU: checker of L0 gives the address", nd_model_get_reg(2), 0x01020304);

  /* both generators of an access marked */
  gen_program(-1);
  set_faultvec(GEN_BIT(0) | GEN_BIT(3));
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  check("both marked traps", run(1), ND_STEP_TRAP);
  check("both marked mcause", nd_model_trap_mcause(), 2);

  /* no eligible third: a transient is replayed, a stuck generator takes McAgu */
  gen_program(-1);
  set_faultvec(GEN_BIT(1) | GEN_BIT(2) | GEN_BIT(4) | GEN_BIT(5));
  pc = code_pc;
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  nd_model_gen_flip(pc, 3, 0x100);
  check("transient commits", run(1), ND_STEP_COMMIT);
  check("transient once", nd_model_get_ptr(0, 1), 0x20004);
  check("transient marks nothing", nd_model_get_csr(FAULTVEC), GEN_BIT(1) | GEN_BIT(2) | GEN_BIT(4) | GEN_BIT(5));
  check("transient record", record_word(0, 2), gen_record(7, 2, 0, 7));
  check("transient third address", record_word(0, 5), 0);
  check("transient counts nothing", nd_model_get_csr(GENCOUNT(3)), 0);
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  nd_model_gen_stuck_bits(3, 0x100, 0x100);
  check("mismatch again after the replay", run(1), ND_STEP_TRAP);
  check("McAgu", nd_model_trap_mcause(), 7);

  /* preferred third marked: the first healthy generator outside the pair */
  gen_program(-1);
  set_faultvec(GEN_BIT(4));
  pc = code_pc;
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 1, 4));
  nd_model_gen_flip(pc, 3, 0x1);
  run(1);
  check("fallback third is the checker of L0", record_word(0, 2), gen_record(3, 0, 0, 1));

  /* all three differ */
  pc = gen_program(4);
  nd_model_gen_flip(pc, 0, 0x10);
  nd_model_gen_flip(pc, 4, 0x20);
  check("no majority traps", run(1), ND_STEP_TRAP);
  check("no majority mcause", nd_model_trap_mcause(), 11);
  nd_state.pc = code_pc;
  check("nothing marked", nd_model_get_csr(FAULTVEC), 0);
  check("pointer not written", nd_model_get_ptr(0, 1), 0x20000);
  check("no-majority record", record_word(0, 2), gen_record(7, 3, 0, 4));

  /* a voted bundle drops its own exceptions, and its arithmetic pair is voted with it */
  gen_program(-1);
  set_reg(1, 3);
  pc = code_pc;
  BUNDLE(lsu(4, 0x01, 2, 1, 2, 0, 2), arith(0, 0x01, 2 + 10, 1, 1, 0, 0, 0, 1),
         arith(1, 0x01, 12, 1, 1, 0, 1, 0, 0));
  nd_model_gen_flip(pc, 3, 0x2);
  nd_model_corrupt(pc, 1);
  check("misaligned after the replay", run(2), ND_STEP_TRAP);
  check("misaligned cause", nd_model_trap_cause(), 3);
  check("both votes marked", nd_model_get_csr(FAULTVEC), GEN_BIT(3) | 0x10);
  check("two records", nd_model_vote_records(), 2);
  nd_state.pc = code_pc;
  check("generator record first", record_word(0, 2) >> 24, 1);
  check("arithmetic record after it", record_word(1, 2), 1 | (0 << 12) | (1 << 16) | (2 << 20));
  check("offset mode pointer word repeats the address", record_word(0, 8), 0x20002);
  check("arithmetic record has no pointer words", record_word(1, 8), 0);

  check("ground of operator 22 refused", nd_model_dbg_write(0x280, 22), 1);

  /* a watchpoint on the faulty address is dropped, one on the majority address halts the replay */
  pc = gen_program(4);
  nd_model_dbg_write(0x060, 0x20010);
  nd_model_dbg_write(0x064, 0xffffffff);
  nd_model_dbg_write(0x068, 1);
  nd_model_gen_flip(pc, 0, 0x10);
  check("watchpoint of the faulty copy dropped", run(1), ND_STEP_COMMIT);
  check("and the bundle voted", nd_model_vote_records(), 1);
  pc = code_pc;
  BUNDLE(lsu(5, 0x01, 2, 1, 2, 1, 4));
  nd_model_dbg_write(0x060, 0x20004);
  nd_model_gen_flip(pc, 2, 0x10);
  check("replay halts on the majority address", run(1), ND_STEP_DEBUG);
  check("after its vote", nd_model_vote_records(), 2);

  /* a halt request during the votes: the votes are made, then the halt */
  pc = gen_program(4);
  nd_model_gen_flip(pc, 0, 0x10);
  nd_model_dbg_write(0x000, 1);
  check("votes before the halt", nd_model_vote_before_halt(), 1);
  check("halt before the replayed bundle", nd_model_dbg_halt(pc), ND_HALT_REQUEST);
  check("AGU marked at the halt", nd_model_get_csr(FAULTVEC), GEN_BIT(0));
  check("halt after votes shows no hits", apb_read(0x004, &error) & 0x3f00, 0);
}

int main(void)
{
  test_alu_pairs();
  test_mac();
  test_mac_lanes();
  test_split_pairs();
  test_faults();
  test_voting();
  test_load_store();
  test_control();
  test_ordering();
  test_memory_errors();
  test_interrupts();
  test_protection();
  test_fma();
  test_debug();
  test_third_slot();
  test_generators();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
