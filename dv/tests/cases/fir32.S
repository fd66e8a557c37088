// fir32: FP32 FIR filter with 32 taps, 256 outputs (the 32-tap FIR of "ASIC Design of a
// Shared Vector Coprocessor for Multicores", section IV).
//   y[n] = sum_k h[k] * x[n + k], accumulated in tap order with fused multiply-adds
// Vector: vfmul.vf then vfmacc.vf per tap at e32, m4, strip-mined with vsetvli. Scalar: fmul.s
// then fmadd.s per tap in the same order, so the results agree bit for bit (frm = rne).
// Exit code 1: outputs differ.
#include "pip_test.h"

#define TAPS 32
#define NOUT 256

  .text
  .globl main
main:
  csrwi   frm, 0
  // ---- vector version ----
  la      a1, x_in
  la      a3, y_vec
  li      a4, NOUT
vloop:
  vsetvli t0, a4, e32, m4, ta, ma
  la      a2, h_coef
  flw     ft0, 0(a2)
  vle32.v v4, (a1)
  vfmul.vf v8, v4, ft0
  li      t2, 1
  mv      t3, a1
tap_loop:
  addi    a2, a2, 4
  addi    t3, t3, 4
  flw     ft0, 0(a2)
  vle32.v v4, (t3)
  vfmacc.vf v8, ft0, v4
  addi    t2, t2, 1
  li      t4, TAPS
  blt     t2, t4, tap_loop
  vse32.v v8, (a3)
  slli    t1, t0, 2
  add     a1, a1, t1
  add     a3, a3, t1
  sub     a4, a4, t0
  bnez    a4, vloop

  // ---- scalar version ----
  la      a1, x_in
  la      a3, y_ref
  li      a4, NOUT
sloop:
  la      a2, h_coef
  mv      t3, a1
  flw     ft0, 0(a2)
  flw     ft1, 0(t3)
  fmul.s  ft2, ft0, ft1
  li      t2, 1
stap:
  addi    a2, a2, 4
  addi    t3, t3, 4
  flw     ft0, 0(a2)
  flw     ft1, 0(t3)
  fmadd.s ft2, ft0, ft1, ft2
  addi    t2, t2, 1
  li      t4, TAPS
  blt     t2, t4, stap
  fsw     ft2, 0(a3)
  addi    a1, a1, 4
  addi    a3, a3, 4
  addi    a4, a4, -1
  bnez    a4, sloop

  CHECK_BUF(y_vec, y_ref, NOUT * 4, 1)
  PASS

  .data
  .align 6
// Coefficients and samples: random sign, exponent 2^-4 .. 2^3, random mantissa.
h_coef:
  PIP_RAND_INIT(0x5eed)
  .rept TAPS
  PIP_RAND_NEXT
  .word PIP_RAND_F32(19, 0x7b, 20, 3, 0)
  .endr
  .align 6
x_in:
  .rept NOUT + TAPS - 1
  PIP_RAND_NEXT
  .word PIP_RAND_F32(18, 0x7c, 23, 7, 1)
  .endr
  .bss
  .align 6
y_vec:
  .space NOUT * 4
y_ref:
  .space NOUT * 4
