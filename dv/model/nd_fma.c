#include "nd_model_int.h"

typedef unsigned __int128 u128;

#define SIGN_BIT 0x80000000u
#define ONE 0x3f800000u
#define INF 0x7f800000u
#define MAX_FINITE 0x7f7fffffu
#define CANONICAL_NAN 0x7fc00000u

#define FLAG_NX 0x08
#define FLAG_UF 0x10
#define FLAG_OF 0x20
#define FLAG_NV 0x80

/* CLASSES */
static int is_nan(uint32_t v) { return (v & 0x7f800000u) == INF && (v & 0x7fffffu) != 0; }
static int is_snan(uint32_t v) { return is_nan(v) && !(v & 0x400000u); }
static int is_inf(uint32_t v) { return (v & 0x7fffffffu) == INF; }
static int is_zero(uint32_t v) { return (v & 0x7fffffffu) == 0; }

/* significand of a finite nonzero value, with the exponent of its bit 0 */
static uint32_t unpack(uint32_t v, int *lsb_exp)
{
  int biased = (int)((v >> 23) & 0xff);
  uint32_t fraction = v & 0x7fffffu;
  if (biased == 0) {
    *lsb_exp = -149;
    return fraction;
  }
  *lsb_exp = biased - 150;
  return fraction | 0x800000u;
}

static int top_bit(u128 x)
{
  uint64_t high = (uint64_t)(x >> 64);
  if (high)
    return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll((uint64_t)x);
}

/* ROUNDING */
/* Position of the discarded bits against half an LSB: 0 exact, 1 below,
 * 2 exactly half, 3 above. */
static u128 cut(u128 sig, int shift, int *position)
{
  if (shift <= 0) {
    *position = 0;
    return sig << -shift;
  }
  if (shift >= 128) {
    *position = 1;
    return 0;
  }
  u128 rest = sig & (((u128)1 << shift) - 1);
  u128 half = (u128)1 << (shift - 1);
  *position = rest == 0 ? 0 : rest < half ? 1 : rest == half ? 2 : 3;
  return sig >> shift;
}

static int round_up(int rm, int sign, int position, u128 kept)
{
  switch (rm) {
  case FRM_RNE: return position == 3 || (position == 2 && (kept & 1));
  case FRM_RDN: return position != 0 && sign;
  case FRM_RUP: return position != 0 && !sign;
  default: return 0;
  }
}

/* Rounds sign * sig * 2^exp (sig not zero) to binary32. Tininess is judged
 * after rounding, on the value rounded to 24 bits with an unbounded exponent. */
static uint32_t round_pack(int sign, u128 sig, int exp, int rm, int *flags)
{
  int e = top_bit(sig) + exp;
  int lsb = e - 23 < -149 ? -149 : e - 23;
  int position;
  u128 kept = cut(sig, lsb - exp, &position);
  uint32_t sign_bits = sign ? SIGN_BIT : 0;

  kept += (u128)round_up(rm, sign, position, kept);
  if (kept >> 24) {
    kept >>= 1;
    lsb++;
  }

  int tiny = 0;
  if (e < -126) {
    int unbounded_position;
    u128 unbounded = cut(sig, e - 23 - exp, &unbounded_position);
    unbounded += (u128)round_up(rm, sign, unbounded_position, unbounded);
    tiny = e + (int)(unbounded >> 24) < -126;
  }

  if (position != 0)
    *flags |= FLAG_NX;
  if (tiny && position != 0)
    *flags |= FLAG_UF;

  int biased = kept >> 23 ? lsb + 150 : 0;
  if (biased >= 0xff) {
    int to_inf = rm == FRM_RNE || (rm == FRM_RUP && !sign) || (rm == FRM_RDN && sign);
    *flags |= FLAG_OF | FLAG_NX;
    return sign_bits | (to_inf ? INF : MAX_FINITE);
  }
  return sign_bits | ((uint32_t)biased << 23) | ((uint32_t)kept & 0x7fffffu);
}

/* EXECUTION */
static uint32_t invalid(int *flags)
{
  *flags |= FLAG_NV;
  return CANONICAL_NAN;
}

uint32_t fma_execute(int opcode, int rm, uint32_t s1, uint32_t s2, uint32_t s3, int *flags)
{
  uint32_t a = s1, b = s2, c = s3;
  int has_addend = 1;

  /* operands as one fused a * b + c */
  switch (opcode) {
  case OP_FMSUB: c ^= SIGN_BIT; break;
  case OP_FNMSUB: a ^= SIGN_BIT; break;
  case OP_FNMADD: a ^= SIGN_BIT; c ^= SIGN_BIT; break;
  case OP_FADD: b = ONE; c = s2; break;
  case OP_FSUB: b = ONE; c = s2 ^ SIGN_BIT; break;
  case OP_FMUL: has_addend = 0; break;
  default: break;
  }
  *flags = 0;

  /* NaN operands */
  int inf_times_zero = (is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b));
  if (is_nan(a) || is_nan(b) || (has_addend && is_nan(c))) {
    if (is_snan(a) || is_snan(b) || (has_addend && is_snan(c)) || inf_times_zero)
      *flags |= FLAG_NV;
    return CANONICAL_NAN;
  }

  /* infinities */
  int product_sign = (int)((a ^ b) >> 31);
  int addend_sign = (int)(c >> 31);
  if (inf_times_zero)
    return invalid(flags);
  if (is_inf(a) || is_inf(b)) {
    if (has_addend && is_inf(c) && addend_sign != product_sign)
      return invalid(flags);
    return (product_sign ? SIGN_BIT : 0) | INF;
  }
  if (has_addend && is_inf(c))
    return c;

  /* zeros */
  if (is_zero(a) || is_zero(b)) {
    if (!has_addend)
      return product_sign ? SIGN_BIT : 0;
    if (!is_zero(c))
      return c;
    if (product_sign == addend_sign)
      return c;
    return rm == FRM_RDN ? SIGN_BIT : 0;
  }

  int a_exp, b_exp, c_exp;
  u128 product = (u128)unpack(a, &a_exp) * unpack(b, &b_exp);
  int product_exp = a_exp + b_exp;
  if (!has_addend || is_zero(c))
    return round_pack(product_sign, product, product_exp, rm, flags);

  /* exact sum in a 128-bit window under the larger term's top bit */
  u128 addend = unpack(c, &c_exp);
  int product_top = product_exp + top_bit(product);
  int addend_top = c_exp + top_bit(addend);
  u128 big = product, small = addend;
  int big_exp = product_exp, small_exp = c_exp;
  int big_sign = product_sign, small_sign = addend_sign;
  if (addend_top > product_top) {
    big = addend, small = product;
    big_exp = c_exp, small_exp = product_exp;
    big_sign = addend_sign, small_sign = product_sign;
  }

  int window_exp = big_exp + top_bit(big) - 125;
  big <<= big_exp - window_exp;
  int shift = small_exp - window_exp;
  if (shift >= 0) {
    small <<= shift;
  } else if (-shift >= 128) {
    small = 1;
  } else {
    /* The bits shifted out only count as sticky, kept in bit 0. */
    u128 lost = small & (((u128)1 << -shift) - 1);
    small = (small >> -shift) | (lost != 0);
  }

  u128 sum;
  int sign = big_sign;
  if (big_sign == small_sign) {
    sum = big + small;
  } else if (big >= small) {
    sum = big - small;
  } else {
    sum = small - big;
    sign = small_sign;
  }
  if (sum == 0)
    return rm == FRM_RDN ? SIGN_BIT : 0;
  return round_pack(sign, sum, window_exp, rm, flags);
}
