// fir: Q15 fixed-point FIR filter, 16 taps, 256 outputs (the fir test of "Design of a High
// Performance Vector Processor Based on RISC-V Architecture", section 4.1, table 2).
//   y[n] = sat16(round((sum_k h[k] * x[n + k]) >> 15)), rounding to nearest up (vxrm = rnu)
// Vector: widening multiply-accumulate into 32-bit sums (vwmul.vx, vwmacc.vx at e16, m2),
// narrowing clip (vnclip.wi, sets vxsat), strip-mined with vsetvli. Scalar: the same sums in
// 64-bit registers, rounding and saturation by compare. Exit code 1: outputs differ,
// 2: vxsat not set although some output saturates.
#include "pip_test.h"

#define TAPS 16
#define NOUT 256

  .text
  .globl main
main:
  csrwi   vxrm, 0
  csrwi   vxsat, 0
  // ---- vector version ----
  la      a1, x_in
  la      a3, y_vec
  li      a4, NOUT
vloop:
  vsetvli t0, a4, e16, m2, ta, ma
  la      a2, h_coef
  lh      t1, 0(a2)
  vle16.v v4, (a1)
  vwmul.vx v8, v4, t1
  li      t2, 1
  mv      t3, a1
tap_loop:
  addi    a2, a2, 2
  addi    t3, t3, 2
  lh      t1, 0(a2)
  vle16.v v4, (t3)
  vwmacc.vx v8, t1, v4
  addi    t2, t2, 1
  li      t4, TAPS
  blt     t2, t4, tap_loop
  vnclip.wi v12, v8, 15
  vse16.v v12, (a3)
  slli    t1, t0, 1
  add     a1, a1, t1
  add     a3, a3, t1
  sub     a4, a4, t0
  bnez    a4, vloop
  csrr    s1, vxsat

  // ---- scalar version ----
  la      a1, x_in
  la      a3, y_ref
  li      a4, NOUT
  li      s2, 0                 // saturation seen
  li      s3, 32767
  li      s4, -32768
sloop:
  la      a2, h_coef
  mv      t3, a1
  li      t5, 0                 // 64-bit sum
  li      t2, 0
stap:
  lh      t0, 0(a2)
  lh      t1, 0(t3)
  mul     t0, t0, t1
  add     t5, t5, t0
  addi    a2, a2, 2
  addi    t3, t3, 2
  addi    t2, t2, 1
  li      t4, TAPS
  blt     t2, t4, stap
  // vwmacc sums wrap at 32 bits
  sext.w  t5, t5
  li      t0, 0x4000
  add     t5, t5, t0
  srai    t5, t5, 15
  ble     t5, s3, 1f
  mv      t5, s3
  li      s2, 1
1:
  bge     t5, s4, 2f
  mv      t5, s4
  li      s2, 1
2:
  sh      t5, 0(a3)
  addi    a1, a1, 2
  addi    a3, a3, 2
  addi    a4, a4, -1
  bnez    a4, sloop

  CHECK_BUF(y_vec, y_ref, NOUT * 2, 1)
  beqz    s2, 3f
  bnez    s1, 3f
  FAIL(2)
3:
  PASS

  .data
  .align 6
// Coefficients: a low-pass shape with a few large taps so that some outputs saturate.
h_coef:
  .hword 120, -340, 910, -1800, 3300, 6100, 9800, 12700
  .hword 12700, 9800, 6100, 3300, -1800, 910, -340, 120
  .align 6
x_in:
  PIP_RAND_INIT(0x1234)
  .rept NOUT + TAPS - 1
  PIP_RAND_NEXT
  .hword ((pip_rand >> 8) & 0xffff) - 0x8000
  .endr
  .bss
  .align 6
y_vec:
  .space NOUT * 2
y_ref:
  .space NOUT * 2
