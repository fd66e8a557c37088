// variance: mean, variance and deviations of 300 int32 samples (the variance test of "Design
// of a High Performance Vector Processor Based on RISC-V Architecture", section 4.1, table 2).
//   sum = sum x, sq = sum x^2 (64-bit), mean = sum / N, var = (N sq - sum^2) / N^2,
//   d[i] = x[i] - mean
// Vector: strips at e32, m2: vwredsum.vs into a 64-bit sum, vwmul.vv then vredsum.vs at e64,
// m4 for the sum of squares, vmv.x.s to read them; vsub.vx for the deviations. Scalar: the
// same sums with lw/mul/add. Exit code 1: sum, 2: sum of squares, 3: deviations differ.
#include "pip_test.h"

#define N 300

  .text
  .globl main
main:
  // ---- vector version ----
  vsetivli zero, 1, e64, m1, ta, ma
  vmv.v.i v1, 0
  vmv.v.i v2, 0
  la      a1, samples
  li      a0, N
vstrip:
  vsetvli t0, a0, e32, m2, ta, ma
  vle32.v v4, (a1)
  vwredsum.vs v1, v4, v1
  vwmul.vv v8, v4, v4
  vsetvli zero, t0, e64, m4, ta, ma
  vredsum.vs v2, v8, v2
  slli    t1, t0, 2
  add     a1, a1, t1
  sub     a0, a0, t0
  bnez    a0, vstrip
  vsetivli zero, 1, e64, m1, ta, ma
  vmv.x.s s1, v1               // sum
  vmv.x.s s2, v2               // sum of squares
  li      t0, N
  div     s3, s1, t0           // mean
  la      t1, results
  sd      s1, 0(t1)
  sd      s2, 8(t1)
  sd      s3, 16(t1)
  mul     t2, s2, t0
  mul     t3, s1, s1
  sub     t2, t2, t3
  mul     t3, t0, t0
  div     t2, t2, t3
  sd      t2, 24(t1)           // variance
  la      a1, samples
  la      a2, dev_vec
  li      a0, N
vdev:
  vsetvli t0, a0, e32, m8, ta, ma
  vle32.v v8, (a1)
  vsub.vx v16, v8, s3
  vse32.v v16, (a2)
  slli    t1, t0, 2
  add     a1, a1, t1
  add     a2, a2, t1
  sub     a0, a0, t0
  bnez    a0, vdev

  // ---- scalar version ----
  la      a1, samples
  li      a0, N
  li      s4, 0
  li      s5, 0
ssum:
  lw      t0, 0(a1)
  add     s4, s4, t0
  mul     t0, t0, t0
  add     s5, s5, t0
  addi    a1, a1, 4
  addi    a0, a0, -1
  bnez    a0, ssum
  li      t0, N
  div     s6, s4, t0
  la      a1, samples
  la      a2, dev_ref
  li      a0, N
sdev:
  lw      t0, 0(a1)
  subw    t0, t0, s6
  sw      t0, 0(a2)
  addi    a1, a1, 4
  addi    a2, a2, 4
  addi    a0, a0, -1
  bnez    a0, sdev

  beq     s1, s4, 1f
  FAIL(1)
1:
  beq     s2, s5, 2f
  FAIL(2)
2:
  CHECK_BUF(dev_vec, dev_ref, N * 4, 3)
  PASS

  .data
  .align 6
samples:
  PIP_RAND_INIT(0x7a7)
  .rept N
  PIP_RAND_NEXT
  .word ((pip_rand >> 12) & 0xffff) - 0x7000
  .endr
  .bss
  .align 6
results:
  .space 32
dev_vec:
  .space N * 4
dev_ref:
  .space N * 4
