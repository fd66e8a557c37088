// Shared definitions of the test programs (included by crt0.S and every program).
#ifndef PIP_TEST_H
#define PIP_TEST_H

// mstatus.VS = Initial (bits 10:9 = 01), mstatus.FS = Initial (bits 14:13 = 01)
#define MSTATUS_VS_FS_INITIAL 0x2200

// Return code of main for a self-check mismatch: (check number << 8) | detail
#define FAIL_CODE(n) ((n) & 0x7f)

// End the program: pass, or fail with a code (1..127).
#define PASS li a0, 0; j pip_exit
#define FAIL(code) li a0, code; j pip_exit

// Compare len bytes at a and b; on a difference end the program with code.
// Clobbers a0-a2, t0-t2 and ra (main never returns: it ends through PASS or FAIL).
#define CHECK_BUF(a, b, len, code) \
  la a0, a; la a1, b; li a2, len; call pip_memcmp; li a1, code; bnez a0, pip_fail_with_a1

// Deterministic input data: an LCG evaluated by the assembler.
// PIP_RAND_INIT sets the seed; each PIP_RAND_NEXT advances it; pip_rand holds the value.
#define PIP_RAND_INIT(s) .set pip_rand, (s)
#define PIP_RAND_NEXT .set pip_rand, ((pip_rand * 1103515245 + 12345) & 0x7fffffff)

// Invokes macro mac for every legal (SEW, LMUL) pair of ELEN = 64 as
// mac sew, lmul, log2(lmul), a, b, c (a, b, c passed through).
.macro PIP_FOR_EACH_VTYPE mac, a, b, c
  \mac 8, mf8, -3, \a, \b, \c
  \mac 8, mf4, -2, \a, \b, \c
  \mac 8, mf2, -1, \a, \b, \c
  \mac 8, m1, 0, \a, \b, \c
  \mac 8, m2, 1, \a, \b, \c
  \mac 8, m4, 2, \a, \b, \c
  \mac 8, m8, 3, \a, \b, \c
  \mac 16, mf4, -2, \a, \b, \c
  \mac 16, mf2, -1, \a, \b, \c
  \mac 16, m1, 0, \a, \b, \c
  \mac 16, m2, 1, \a, \b, \c
  \mac 16, m4, 2, \a, \b, \c
  \mac 16, m8, 3, \a, \b, \c
  \mac 32, mf2, -1, \a, \b, \c
  \mac 32, m1, 0, \a, \b, \c
  \mac 32, m2, 1, \a, \b, \c
  \mac 32, m4, 2, \a, \b, \c
  \mac 32, m8, 3, \a, \b, \c
  \mac 64, m1, 0, \a, \b, \c
  \mac 64, m2, 1, \a, \b, \c
  \mac 64, m4, 2, \a, \b, \c
  \mac 64, m8, 3, \a, \b, \c
.endm

// Sets vl for the current vtype from t0 = VLMAX: full = 0 gives 3/4 VLMAX - 1 (at least 1),
// so that there is a tail; full = 1 keeps VLMAX. Clobbers t3.
.macro PIP_SET_VL sew, lmul, tp, mp, full
  vsetvli t0, zero, e\sew, \lmul, \tp, \mp
  .if \full == 0
  srli    t3, t0, 2
  sub     t3, t0, t3
  addi    t3, t3, -1
  bnez    t3, .Lvl\@
  li      t3, 1
.Lvl\@:
  vsetvli t0, t3, e\sew, \lmul, \tp, \mp
  .endif
.endm

// vstart = vl >> shift (t0 = vl): always below VLMAX, as RVV 1.0 section 3.7 reserves
// larger values. Clobbers t3.
.macro PIP_VSTART shift
  srli    t3, t0, \shift
  csrw    vstart, t3
.endm

// FP32 bit pattern from pip_rand: sign from bit sbit, biased exponent exp0 + (pip_rand >> eshift
// & emask), mantissa from pip_rand >> mshift.
#define PIP_RAND_F32(sbit, exp0, eshift, emask, mshift) \
  ((((pip_rand >> (sbit)) & 1) << 31) | (((exp0) + ((pip_rand >> (eshift)) & (emask))) << 23) | \
   ((pip_rand >> (mshift)) & 0x7fffff))

#endif
