// pip_model_fp_test.cpp: the model's IEEE 754 arithmetic against the host's FPU.
//
// The host FPU (SSE2 scalar instructions, tininess detected after rounding as in RISC-V) is an
// independent implementation of IEEE 754 binary32 and binary64. For random operands biased
// towards hard cases (subnormals, cancellation, overflow, ties, special values), in the four
// rounding modes the host offers (RNE, RTZ, RDN, RUP), the model's add, sub, mul, div, sqrt,
// fused multiply-add, binary64-to-binary32 conversion and int64-to-FP conversion must give the
// same bits and the same exception flags. Where the host result is a NaN the model must return
// the RISC-V canonical NaN (the host propagates payloads instead). Fixed seed; prints
// "TEST PASSED" or "TEST FAILED: <n> mismatches" (with PIP_MODEL_DPI_TEST: provides
// pip_model_fp_selftest() for the model_dpi bench instead of main).
#include <cfenv>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>

#include "../pip_model_int.h"

using namespace pip_model;

namespace {

uint64_t rng_state = 0x9e3779b97f4a7c15ULL;
uint64_t rnd() {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

// A random value of width w with a biased exponent.
uint64_t operand(unsigned w) {
  const unsigned mb = w == 64 ? 52 : 23, eb = w == 64 ? 11 : 8;
  const uint64_t emax = (1ULL << eb) - 1;
  uint64_t e;
  switch (rnd() % 8) {
    case 0: e = 0; break;                        // zero / subnormal
    case 1: e = 1 + rnd() % 3; break;            // smallest normals
    case 2: e = emax - 1 - rnd() % 2; break;     // near overflow
    case 3: e = emax; break;                     // inf / NaN
    case 4: e = (emax >> 1) + rnd() % 3; break;  // around 1.0 (cancellation, ties)
    default: e = rnd() & emax; break;
  }
  uint64_t m = rnd() & ((1ULL << mb) - 1);
  if (rnd() % 4 == 0) m &= ~((1ULL << (rnd() % mb)) - 1);  // few significant bits
  if (e == emax && rnd() % 2) m = 0;                        // infinity
  return ((rnd() & 1) << (w - 1)) | (e << mb) | m;
}

uint8_t host_flags() {
  const int f = std::fetestexcept(FE_ALL_EXCEPT);
  uint8_t r = 0;
  if (f & FE_INVALID) r |= fp::NV;
  if (f & FE_DIVBYZERO) r |= fp::DZ;
  if (f & FE_OVERFLOW) r |= fp::OF;
  if (f & FE_UNDERFLOW) r |= fp::UF;
  if (f & FE_INEXACT) r |= fp::NX;
  return r;
}

const int host_rm[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};

float f32(uint64_t v) {
  uint32_t u = (uint32_t)v;
  float f;
  std::memcpy(&f, &u, 4);
  return f;
}
double f64(uint64_t v) {
  double d;
  std::memcpy(&d, &v, 8);
  return d;
}
uint64_t bits(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}
uint64_t bits(double d) {
  uint64_t u;
  std::memcpy(&u, &d, 8);
  return u;
}

int g_fail = 0;
long g_cases = 0;

void compare(const char* op, unsigned w, unsigned rm, uint64_t a, uint64_t b, uint64_t c,
             uint64_t host, uint8_t hfl, uint64_t model, uint8_t mfl) {
  g_cases++;
  const bool host_nan = fp::is_nan(host, w);
  const bool ok = (host_nan ? model == fp::canonical_nan(w) : model == host) && hfl == mfl;
  if (!ok && g_fail++ < 20)
    std::printf("mismatch %s f%u rm=%u a=%llx b=%llx c=%llx: host %llx/%02x model %llx/%02x\n",
                op, w, rm, (unsigned long long)a, (unsigned long long)b, (unsigned long long)c,
                (unsigned long long)host, hfl, (unsigned long long)model, mfl);
}

template <typename T>
void run_width(unsigned w, long n) {
  for (long i = 0; i < n; i++) {
    const uint64_t a = operand(w), b = operand(w), c = operand(w);
    const unsigned rm = (unsigned)(rnd() % 4);
    std::fesetround(host_rm[rm]);
    volatile T x = w == 64 ? (T)f64(a) : (T)f32(a);
    volatile T y = w == 64 ? (T)f64(b) : (T)f32(b);
    volatile T z = w == 64 ? (T)f64(c) : (T)f32(c);
    for (int op = 0; op < 6; op++) {
      uint8_t mfl = 0;
      uint64_t model = 0;
      std::feclearexcept(FE_ALL_EXCEPT);
      volatile T r;
      switch (op) {
        case 0: r = x + y; model = fp::add(a, b, w, rm, &mfl); break;
        case 1: r = x - y; model = fp::sub(a, b, w, rm, &mfl); break;
        case 2: r = x * y; model = fp::mul(a, b, w, rm, &mfl); break;
        case 3: r = x / y; model = fp::div(a, b, w, rm, &mfl); break;
        case 4: r = std::sqrt((T)x); model = fp::sqrt(a, w, rm, &mfl); break;
        default: r = std::fma((T)x, (T)y, (T)z); model = fp::fma(a, b, c, w, rm, &mfl); break;
      }
      uint8_t hfl = host_flags();
      // IEEE 754 leaves invalid for (inf x 0) + qNaN to the implementation; the RISC-V F
      // extension raises it, the host does not.
      const bool inf_zero = (std::isinf((T)x) && (T)y == 0) || ((T)x == 0 && std::isinf((T)y));
      if (op == 5 && inf_zero && std::isnan((T)z)) hfl |= fp::NV;
      static const char* names[6] = {"add", "sub", "mul", "div", "sqrt", "fma"};
      compare(names[op], w, rm, a, b, c, bits((T)r), hfl, model, mfl);
    }
  }
}

void run_conversions(long n) {
  for (long i = 0; i < n; i++) {
    const unsigned rm = (unsigned)(rnd() % 4);
    std::fesetround(host_rm[rm]);
    // binary64 -> binary32
    const uint64_t a = operand(64);
    uint8_t mfl = 0;
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile double d = f64(a);
    volatile float f = (float)d;
    uint8_t hfl = host_flags();
    uint64_t model = fp::cvt_f2f(a, 64, 32, rm, &mfl);
    compare("f64->f32", 32, rm, a, 0, 0, bits((float)f), hfl, model, mfl);
    // int64 -> binary64 and binary32
    const uint64_t v = rnd() >> (rnd() % 64);
    const int64_t sv = (rnd() & 1) ? -(int64_t)v : (int64_t)v;
    volatile int64_t vi = sv;
    mfl = 0;
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile double dd = (double)vi;
    hfl = host_flags();
    model = fp::cvt_i2f((uint64_t)sv, 64, true, 64, rm, &mfl);
    compare("i64->f64", 64, rm, (uint64_t)sv, 0, 0, bits((double)dd), hfl, model, mfl);
    mfl = 0;
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile float ff = (float)vi;
    hfl = host_flags();
    model = fp::cvt_i2f((uint64_t)sv, 64, true, 32, rm, &mfl);
    compare("i64->f32", 32, rm, (uint64_t)sv, 0, 0, bits((float)ff), hfl, model, mfl);
  }
}

// Runs every comparison; returns the number of mismatches.
int run_all() {
  run_width<float>(32, 200000);
  run_width<double>(64, 200000);
  run_conversions(100000);
  std::fesetround(FE_TONEAREST);
  std::printf("FP host comparison: %ld cases, %d mismatches\n", g_cases, g_fail);
  return g_fail;
}

}  // namespace

#ifdef PIP_MODEL_DPI_TEST
// Called over DPI-C by the model_dpi bench, which prints the final line.
extern "C" int pip_model_fp_selftest() { return run_all(); }
#else
int main() {
  const int fail = run_all();
  if (fail) {
    std::printf("TEST FAILED: %d mismatches\n", fail);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
#endif
