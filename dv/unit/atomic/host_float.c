#include <fenv.h>
#include <float.h>
#include <stdint.h>
#include <string.h>

#if !defined(FLT_EVAL_METHOD) || FLT_EVAL_METHOD != 0
#error "float additions must be evaluated in single precision"
#endif

/* some simulators build this file as c++ */
#ifdef __cplusplus
extern "C" {
#endif

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* every nan is reported as the canonical quiet nan */
unsigned int host_fadd(unsigned int a, unsigned int b) {
  volatile float left = to_float(a);
  volatile float right = to_float(b);
  volatile float sum = left + right;
  if (sum != sum) {
    return 0x7fc00000u;
  }
  return to_bits(sum);
}

/* classes of a case, so that the bench can show that it reached them:
   1 subnormal result, 2 overflow of finite operands, 4 exact cancellation of
   nonzero operands, 8 an exact tie between two floats, 16 nan result */
int host_fadd_kind(unsigned int a, unsigned int b) {
  uint32_t sum = host_fadd(a, b);
  uint32_t a_exponent = (a >> 23) & 0xffu;
  uint32_t b_exponent = (b >> 23) & 0xffu;
  int kind = 0;
  if (((sum >> 23) & 0xffu) == 0 && (sum & 0x7fffffu) != 0) {
    kind |= 1;
  }
  if (a_exponent != 0xffu && b_exponent != 0xffu && (sum & 0x7fffffffu) == 0x7f800000u) {
    kind |= 2;
  }
  if ((a & 0x7fffffffu) != 0 && (sum & 0x7fffffffu) == 0) {
    kind |= 4;
  }
  if (sum == 0x7fc00000u) {
    kind |= 16;
  }
  /* operands less than 29 binades apart add exactly in double precision */
  if (a_exponent != 0xffu && b_exponent != 0xffu && (sum & 0x7fffffffu) < 0x7f800000u &&
      (a_exponent > b_exponent ? a_exponent - b_exponent : b_exponent - a_exponent) < 29) {
    double exact = (double)to_float(a) + (double)to_float(b);
    double rounded = (double)to_float(sum);
    if (exact != rounded) {
      uint32_t magnitude = sum & 0x7fffffffu;
      int away = (exact > rounded) == ((sum >> 31) == 0);
      uint32_t neighbour = (sum & 0x80000000u) | (away ? magnitude + 1 : magnitude - 1);
      double other = (double)to_float(neighbour);
      if (exact - rounded == other - exact) {
        kind |= 8;
      }
    }
  }
  return kind;
}

/* the comparison is meaningless under another rounding mode or with
   subnormals flushed, so the bench refuses to run then */
int host_float_usable(void) {
  if (fegetround() != FE_TONEAREST) {
    return 0;
  }
  if (host_fadd(0x00000001u, 0x00000001u) != 0x00000002u) {
    return 0;
  }
  if (host_fadd(0x00800000u, 0x80000001u) != 0x007fffffu) {
    return 0;
  }
  return 1;
}

#ifdef __cplusplus
}
#endif
