// sigconv: iterative signal convergence in FP32 (the Signal Converge test of "Design of a
// High Performance Vector Processor Based on RISC-V Architecture", section 4.1, table 2).
// A 100-sample state x approaches a target t by x += mu (t - x), mu = 1/4, until the largest
// error max |t - x| measured in an iteration is below 2^-10 (at most 200 iterations).
// Vector: per strip at e32, m4: vfsub, vfmacc.vf, |e| by vfsgnjx, vfredmax.vs into a running
// maximum; the maximum is read with vfmv.f.s. Scalar: fsub.s, fmadd.s, fsgnjx.s, fmax.s in
// the same order. Exit code 1: states differ, 2: iteration counts differ, 3: no convergence.
#include "pip_test.h"

#define N 100
#define MAXIT 200

  .text
  .globl main
main:
  csrwi   frm, 0
  la      t0, consts
  flw     fs0, 0(t0)           // mu
  flw     fs1, 4(t0)           // eps
  // ---- vector version ----
  li      s1, 0                // iterations
viter:
  vsetivli zero, 1, e32, m1, ta, ma
  vmv.v.i v1, 0                // running maximum
  la      a1, target
  la      a2, x_vec
  li      a0, N
vstrip:
  vsetvli t0, a0, e32, m4, ta, ma
  vle32.v v4, (a1)
  vle32.v v8, (a2)
  vfsub.vv v12, v4, v8
  vfmacc.vf v8, fs0, v12
  vse32.v v8, (a2)
  vfsgnjx.vv v12, v12, v12
  vfredmax.vs v1, v12, v1
  slli    t1, t0, 2
  add     a1, a1, t1
  add     a2, a2, t1
  sub     a0, a0, t0
  bnez    a0, vstrip
  vfmv.f.s fa0, v1
  addi    s1, s1, 1
  flt.s   t1, fa0, fs1
  bnez    t1, vdone
  li      t1, MAXIT
  blt     s1, t1, viter
vdone:

  // ---- scalar version ----
  li      s2, 0
siter:
  fmv.w.x fa0, zero
  la      a1, target
  la      a2, x_ref
  li      a0, N
selem:
  flw     ft0, 0(a1)
  flw     ft1, 0(a2)
  fsub.s  ft2, ft0, ft1
  fmadd.s ft1, fs0, ft2, ft1
  fsw     ft1, 0(a2)
  fsgnjx.s ft2, ft2, ft2
  fmax.s  fa0, fa0, ft2
  addi    a1, a1, 4
  addi    a2, a2, 4
  addi    a0, a0, -1
  bnez    a0, selem
  addi    s2, s2, 1
  flt.s   t1, fa0, fs1
  bnez    t1, sdone
  li      t1, MAXIT
  blt     s2, t1, siter
sdone:

  CHECK_BUF(x_vec, x_ref, N * 4, 1)
  beq     s1, s2, 1f
  FAIL(2)
1:
  li      t1, MAXIT
  blt     s1, t1, 2f
  FAIL(3)
2:
  PASS

  .data
  .align 6
consts:
  .word 0x3e800000, 0x3a800000  // 0.25, 2^-10
  .align 6
// Target: random sign, magnitude in [1, 2)
target:
  PIP_RAND_INIT(0x51c)
  .rept N
  PIP_RAND_NEXT
  .word ((pip_rand & 0x100) << 23) | (0x7f << 23) | ((pip_rand >> 4) & 0x7fffff)
  .endr
  .bss
  .align 6
x_vec:
  .space N * 4
x_ref:
  .space N * 4
