#include "nd_model_int.h"

typedef __int128 wide_t;

/* SATURATION AND LANES */
static int64_t saturate(wide_t x, int width, int *flag)
{
  wide_t high = ((wide_t)1 << (width - 1)) - 1;
  wide_t low = -((wide_t)1 << (width - 1));
  if (x > high) {
    *flag = 1;
    return (int64_t)high;
  }
  if (x < low) {
    *flag = 1;
    return (int64_t)low;
  }
  return (int64_t)x;
}

static int32_t sx16(uint32_t v) { return (int16_t)(v & 0xffff); }

static int64_t lane_ext(uint32_t lane, int unsigned_lane)
{
  return unsigned_lane ? (int64_t)(lane & 0xffff) : (int64_t)sx16(lane);
}

static uint32_t lanes(uint32_t lo, uint32_t hi)
{
  return (lo & 0xffff) | ((hi & 0xffff) << 16);
}

static int64_t floor_shift(wide_t x, int n)
{
  /* arithmetic shift right on a signed 128-bit value is a floor divide */
  return (int64_t)(x >> n);
}

static int64_t q15(wide_t x, int *flag)
{
  return saturate(floor_shift(x + (1 << 14), 15), 16, flag);
}

int arith_class(int opcode)
{
  if (opcode < 0x20)
    return ((opcode >> 3) & 3) == 3 ? CLASS_FMA : CLASS_ALU;
  if (opcode < 0x30)
    return CLASS_SHF;
  return CLASS_MAC;
}

/* ALU */
static uint32_t alu(int opcode, uint32_t s1, uint32_t s2, uint32_t s3, int *flag)
{
  int32_t a = (int32_t)s1;
  int32_t b = (int32_t)s2;
  uint32_t lo, hi;

  switch (opcode) {
  case 0x01: return s1 + s2;
  case 0x02: return s1 - s2;
  case 0x03: return (uint32_t)saturate((wide_t)a + b, 32, flag);
  case 0x04: return (uint32_t)saturate((wide_t)a - b, 32, flag);
  case 0x05: return s1 & s2;
  case 0x06: return s1 | s2;
  case 0x07: return s1 ^ s2;
  case 0x08: return s1 & ~s2;
  case 0x09: return s1 == s2;
  case 0x0a: return a < b;
  case 0x0b: return s1 < s2;
  case 0x0c: return (uint32_t)(a < b ? a : b);
  case 0x0d: return (uint32_t)(a > b ? a : b);
  case 0x0e: return s1 < s2 ? s1 : s2;
  case 0x0f: return s1 > s2 ? s1 : s2;
  case 0x10: return a < 0 ? 0u - s1 : s1;
  case 0x11: return (uint32_t)saturate(a < 0 ? -(wide_t)a : (wide_t)a, 32, flag);
  case 0x12: return s3 != 0 ? s1 : s2;
  case 0x13: return lanes(s1 + s2, (s1 >> 16) + (s2 >> 16));
  case 0x14: return lanes(s1 - s2, (s1 >> 16) - (s2 >> 16));
  case 0x15:
    lo = (uint32_t)saturate((wide_t)sx16(s1) + sx16(s2), 16, flag);
    hi = (uint32_t)saturate((wide_t)sx16(s1 >> 16) + sx16(s2 >> 16), 16, flag);
    return lanes(lo, hi);
  case 0x16:
    lo = (uint32_t)saturate((wide_t)sx16(s1) - sx16(s2), 16, flag);
    hi = (uint32_t)saturate((wide_t)sx16(s1 >> 16) - sx16(s2 >> 16), 16, flag);
    return lanes(lo, hi);
  case 0x17: return (s2 & 0xffff) << 16;
  default: return 0;
  }
}

/* SHIFTER */
static uint32_t count_leading(uint32_t v, uint32_t bit_value, int from)
{
  uint32_t n = 0;
  for (int i = from; i >= 0; i--) {
    if (((v >> i) & 1) != bit_value)
      break;
    n++;
  }
  return n;
}

static uint32_t shifter(int opcode, uint32_t s1, uint32_t s2, int *flag)
{
  int n = s2 & 31;
  int m = s2 & 15;
  uint32_t lo, hi;

  switch (opcode) {
  case 0x20: return s1 << n;
  case 0x21: return s1 >> n;
  case 0x22: return (uint32_t)((int32_t)s1 >> n);
  case 0x23: return n ? (s1 >> n) | (s1 << (32 - n)) : s1;
  case 0x24: return (uint32_t)saturate((wide_t)(int32_t)s1 * ((int64_t)1 << n), 32, flag);
  case 0x25: return lanes((s1 & 0xffff) << m, (s1 >> 16) << m);
  case 0x26: return lanes((s1 & 0xffff) >> m, (s1 >> 16) >> m);
  case 0x27: return lanes((uint32_t)(sx16(s1) >> m), (uint32_t)(sx16(s1 >> 16) >> m));
  case 0x28:
    lo = (uint32_t)saturate((wide_t)sx16(s1) * (1 << m), 16, flag);
    hi = (uint32_t)saturate((wide_t)sx16(s1 >> 16) * (1 << m), 16, flag);
    return lanes(lo, hi);
  case 0x29: return count_leading(s1, s1 >> 31, 30);
  case 0x2a: return count_leading(s1, 0, 31);
  default: return 0;
  }
}

/* MAC CLASS */
static uint64_t accumulate(int ctl, uint64_t acc, wide_t term, int *flag)
{
  wide_t base = (ctl & 8) ? 0 : (wide_t)(((int64_t)(acc << 24)) >> 24);
  wide_t sum = (ctl & 4) ? base - term : base + term;
  return (uint64_t)saturate(sum, 40, flag) & ACC_MASK;
}

static int64_t extract(uint64_t acc, int n, int ctl, int *flag)
{
  int64_t v = ((int64_t)(acc << 24)) >> 24;
  int rounding = ctl & 3;
  int sat_mode = (ctl >> 2) & 3;
  wide_t r;

  if (n == 0 || rounding == 0 || rounding == 3) {
    r = floor_shift(v, n);
  } else if (rounding == 1) {
    r = floor_shift((wide_t)v + ((wide_t)1 << (n - 1)), n);
  } else {
    wide_t q = floor_shift(v, n);
    wide_t rem = (wide_t)v - q * ((wide_t)1 << n);
    wide_t half = (wide_t)1 << (n - 1);
    if (rem > half || (rem == half && (q & 1)))
      q++;
    r = q;
  }

  if (sat_mode == 1)
    return saturate(r, 32, flag);
  if (sat_mode == 2)
    return saturate(r, 16, flag);
  return (int64_t)(int32_t)(uint32_t)r;
}

static uint64_t mac(int opcode, int ctl, uint32_t s1, uint32_t s2, uint64_t acc, int n, int *flag)
{
  int u1 = ctl & 1;
  int u2 = (ctl >> 1) & 1;
  int64_t l1 = lane_ext(s1, u1), h1 = lane_ext(s1 >> 16, u1);
  int64_t l2 = lane_ext(s2, u2), h2 = lane_ext(s2 >> 16, u2);
  wide_t e1 = u1 ? (wide_t)s1 : (wide_t)(int32_t)s1;
  wide_t e2 = u2 ? (wide_t)s2 : (wide_t)(int32_t)s2;
  wide_t p = e1 * e2;
  wide_t pq = floor_shift(p + ((wide_t)1 << 30), 31);
  uint32_t lo, hi;

  switch (opcode) {
  case 0x30: return (uint32_t)(l1 * l2);
  case 0x31:
    lo = (uint32_t)q15(l1 * l2, flag);
    hi = (uint32_t)q15(h1 * h2, flag);
    return lanes(lo, hi);
  case 0x32:
    lo = (uint32_t)q15((wide_t)l1 * l2 - (wide_t)h1 * h2, flag);
    hi = (uint32_t)q15((wide_t)l1 * h2 + (wide_t)h1 * l2, flag);
    return lanes(lo, hi);
  case 0x33: return accumulate(ctl, acc, (wide_t)l1 * l2, flag);
  case 0x34: return accumulate(ctl, acc, (wide_t)l1 * l2 + (wide_t)h1 * h2, flag);
  case 0x35: return accumulate(ctl, acc, (wide_t)l1 * l2 - (wide_t)h1 * h2, flag);
  case 0x36: return accumulate(ctl, acc, (wide_t)l1 * h2 + (wide_t)h1 * l2, flag);
  case 0x37: return accumulate(ctl, acc, (ctl & 16) ? pq : p, flag);
  case 0x38:
    if (ctl & 16)
      return (uint32_t)saturate(pq, 32, flag);
    return (uint32_t)(uint64_t)p;
  case 0x39: return accumulate(ctl, acc, e1, flag);
  case 0x3a: return (uint32_t)acc;
  case 0x3b: return (uint32_t)(int32_t)(int8_t)(acc >> 32);
  case 0x3c: return (uint32_t)extract(acc, n, ctl, flag);
  default: return 0;
  }
}

/* STUCK LANES */
/* The lane products as the slot forms them (arithmetic notes, Fault
 * injection). A two-pass opcode uses each lane once per pass, so a stuck lane
 * gives its value to both of its products. */
static wide_t wrap_signed(wide_t x, int width)
{
  wide_t span = (wide_t)1 << width;
  x &= span - 1;
  return (x >> (width - 1)) & 1 ? x - span : x;
}

uint64_t arith_mac_stuck(const aop_t *op, int stuck_lanes, const int64_t stuck[2], int *flags)
{
  int ctl = op->in_ctl;
  uint32_t s1 = op->in_s1, s2 = op->in_s2;
  int u1 = ctl & 1;
  int u2 = (ctl >> 1) & 1;
  int64_t l1 = lane_ext(s1, u1), h1 = lane_ext(s1 >> 16, u1);
  int64_t l2 = lane_ext(s2, u2), h2 = lane_ext(s2 >> 16, u2);
  wide_t first[2], second[2] = {0, 0};
  wide_t p, pq;
  uint32_t lo, hi;
  int flag = 0;
  uint64_t value;

  switch (op->opcode) {
  case 0x32:
    first[0] = (wide_t)l1 * l2;
    first[1] = (wide_t)h1 * h2;
    second[0] = (wide_t)l1 * h2;
    second[1] = (wide_t)h1 * l2;
    break;
  case 0x36:
    first[0] = (wide_t)l1 * h2;
    first[1] = (wide_t)h1 * l2;
    break;
  case 0x37:
  case 0x38:
    /* the low half of s1 is always unsigned, as is the low half of s2 */
    first[0] = (wide_t)lane_ext(s1, 1) * lane_ext(s2, 1);
    first[1] = (wide_t)h1 * lane_ext(s2, 1);
    second[0] = (wide_t)lane_ext(s1, 1) * h2;
    second[1] = (wide_t)h1 * h2;
    break;
  default:
    first[0] = (wide_t)l1 * l2;
    first[1] = (wide_t)h1 * h2;
    break;
  }
  for (int lane = 0; lane < 2; lane++)
    if ((stuck_lanes >> lane) & 1)
      first[lane] = second[lane] = wrap_signed(stuck[lane], 34);

  /* the 32 x 32 sum is 66 bits wide and carries the Q31 rounding half */
  p = wrap_signed(first[0] + first[1] * 65536 + second[0] * 65536 + second[1] * 65536 * 65536 +
                      ((ctl & 16) ? (wide_t)1 << 30 : 0),
                  66);
  pq = floor_shift(p, 31);

  switch (op->opcode) {
  case 0x30: value = (uint32_t)first[0]; break;
  case 0x31:
    lo = (uint32_t)q15(first[0], &flag);
    hi = (uint32_t)q15(first[1], &flag);
    value = lanes(lo, hi);
    break;
  case 0x32:
    lo = (uint32_t)q15(first[0] - first[1], &flag);
    hi = (uint32_t)q15(second[0] + second[1], &flag);
    value = lanes(lo, hi);
    break;
  case 0x33: value = accumulate(ctl, op->in_acc, first[0], &flag); break;
  case 0x34:
  case 0x36: value = accumulate(ctl, op->in_acc, first[0] + first[1], &flag); break;
  case 0x35: value = accumulate(ctl, op->in_acc, first[0] - first[1], &flag); break;
  case 0x37: value = accumulate(ctl, op->in_acc, (ctl & 16) ? pq : p, &flag); break;
  case 0x38:
    value = (ctl & 16) ? (uint32_t)saturate(pq, 32, &flag) : (uint32_t)(uint64_t)p;
    break;
  default:
    value = op->value;
    flag = op->flags;
    break;
  }
  *flags = flag;
  return value;
}

/* Operands are read from the state before the bundle, so every syllable of a
 * bundle sees the same register and accumulator values. */
void arith_execute(aop_t *op, const state_t *state)
{
  uint32_t s1 = state->reg[op->src1];
  uint32_t s2 = op->use_imm ? op->imm : state->reg[op->src2];
  uint32_t s3 = op->use_imm ? 0 : state->reg[op->src3];
  int ctl = op->use_imm ? 0 : op->ctl;
  int flag = 0;

  op->in_s1 = s1;
  op->in_s2 = s2;
  op->in_acc = state->acc[op->acc_src];
  op->in_ctl = ctl;

  switch (op->opclass) {
  case CLASS_ALU:
    op->value = alu(op->opcode, s1, s2, s3, &flag);
    break;
  case CLASS_SHF:
    op->value = shifter(op->opcode, s1, s2, &flag);
    break;
  case CLASS_MAC:
    op->value = mac(op->opcode, ctl, s1, s2, state->acc[op->acc_src], op->src2, &flag);
    break;
  case CLASS_FMA:
    op->value = fma_execute(op->opcode, (ctl & 7) == FRM_DYN ? (int)(state->frm & 3) : ctl & 7,
                            s1, s2, s3, &flag);
    break;
  default:
    op->value = 0;
    break;
  }
  op->flags = flag;
}
