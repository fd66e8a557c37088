// seg_cfir: complex FP32 FIR filter over interleaved (re, im) samples, 8 complex taps, 64
// complex outputs:
//   y[n] = sum_k h[k] * x[n + k]   (complex product, accumulated in tap order)
// Vector: vlseg2e32.v splits the samples into a real group (v4..v5) and an imaginary group
// (v6..v7) at e32, m2; the products use vfmul.vf, vfmacc.vf and vfnmsac.vf; vsseg2e32.v writes
// the outputs interleaved again. Scalar: the same operations in the same order with fmul.s,
// fmadd.s and fnmsub.s, so the results agree bit for bit (frm = rne).
//   yr = hr0 * xr0; yr -= hi0 * xi0; yi = hr0 * xi0; yi += hi0 * xr0; then for k = 1 .. 7
//   yr += hrk * xrk; yr -= hik * xik; yi += hrk * xik; yi += hik * xrk
// Exit code 1: outputs differ.
#include "pip_test.h"

#define TAPS 8
#define NOUT 64

  .text
  .globl main
main:
  csrwi   frm, 0
  // ---- vector version ----
  la      a1, x_in
  la      a3, y_vec
  li      a4, NOUT
vloop:
  vsetvli t0, a4, e32, m2, ta, ma
  la      a2, h_coef
  flw     ft0, 0(a2)                  // hr0
  flw     ft1, 4(a2)                  // hi0
  vlseg2e32.v v4, (a1)                // v4..v5 = xr, v6..v7 = xi
  vfmul.vf v8, v4, ft0
  vfnmsac.vf v8, ft1, v6
  vfmul.vf v10, v6, ft0
  vfmacc.vf v10, ft1, v4
  li      t2, 1
  mv      t3, a1
tap_loop:
  addi    a2, a2, 8
  addi    t3, t3, 8
  flw     ft0, 0(a2)
  flw     ft1, 4(a2)
  vlseg2e32.v v4, (t3)
  vfmacc.vf v8, ft0, v4
  vfnmsac.vf v8, ft1, v6
  vfmacc.vf v10, ft0, v6
  vfmacc.vf v10, ft1, v4
  addi    t2, t2, 1
  li      t4, TAPS
  blt     t2, t4, tap_loop
  vsseg2e32.v v8, (a3)                // fields v8..v9 (yr) and v10..v11 (yi)
  slli    t1, t0, 3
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
  flw     ft1, 4(a2)
  flw     ft2, 0(t3)                  // xr
  flw     ft3, 4(t3)                  // xi
  fmul.s  ft4, ft2, ft0               // yr = xr * hr
  fnmsub.s ft4, ft1, ft3, ft4         // yr -= hi * xi
  fmul.s  ft5, ft3, ft0               // yi = xi * hr
  fmadd.s ft5, ft1, ft2, ft5          // yi += hi * xr
  li      t2, 1
stap:
  addi    a2, a2, 8
  addi    t3, t3, 8
  flw     ft0, 0(a2)
  flw     ft1, 4(a2)
  flw     ft2, 0(t3)
  flw     ft3, 4(t3)
  fmadd.s ft4, ft0, ft2, ft4
  fnmsub.s ft4, ft1, ft3, ft4
  fmadd.s ft5, ft0, ft3, ft5
  fmadd.s ft5, ft1, ft2, ft5
  addi    t2, t2, 1
  li      t4, TAPS
  blt     t2, t4, stap
  fsw     ft4, 0(a3)
  fsw     ft5, 4(a3)
  addi    a1, a1, 8
  addi    a3, a3, 8
  addi    a4, a4, -1
  bnez    a4, sloop

  CHECK_BUF(y_vec, y_ref, NOUT * 8, 1)
  PASS

  .data
  .align 6
// Coefficients and samples (re, im pairs): random sign, exponent 2^-4 .. 2^3, random mantissa.
h_coef:
  PIP_RAND_INIT(0xc0f1)
  .rept TAPS * 2
  PIP_RAND_NEXT
  .word PIP_RAND_F32(19, 0x7b, 20, 3, 0)
  .endr
  .align 6
x_in:
  .rept (NOUT + TAPS) * 2
  PIP_RAND_NEXT
  .word PIP_RAND_F32(21, 0x7b, 22, 3, 0)
  .endr
  .align 6
y_vec:
  .zero NOUT * 8
  .align 6
y_ref:
  .zero NOUT * 8
