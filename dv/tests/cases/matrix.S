// matrix: int32 matrix product C = A B with A 12 x 20 and B 20 x 24, and its transpose
// (the matrix test of "Design of a High Performance Vector Processor Based on RISC-V
// Architecture", section 4.1, table 2). Products wrap at 32 bits.
// Vector: per row of C, strips of columns at e32, m4: vmul.vx with A[i][0], then vmacc.vx
// with A[i][k] on unit-stride rows of B; the strip is stored to C (vse32) and to the
// transpose (vsse32, stride 12 elements). Scalar: triple loop with mulw/addw.
// Exit code 1: C differs, 2: transpose differs.
#include "pip_test.h"

#define M 12
#define K 20
#define P 24

  .text
  .globl main
main:
  // ---- vector version ----
  la      a1, mat_a
  la      a3, c_vec
  la      a5, ct_vec
  li      s0, 0                // row i
  li      s5, M * 4            // transpose stride in bytes
vrow:
  li      a4, P
  la      a2, mat_b            // B[0][j0]
  mv      a6, a3
  mv      a7, a5
vstrip:
  vsetvli t0, a4, e32, m4, ta, ma
  lw      t1, 0(a1)
  vle32.v v4, (a2)
  vmul.vx v8, v4, t1
  li      t2, 1
  addi    t3, a2, P * 4
  addi    t4, a1, 4
vk:
  lw      t1, 0(t4)
  vle32.v v4, (t3)
  vmacc.vx v8, t1, v4
  addi    t3, t3, P * 4
  addi    t4, t4, 4
  addi    t2, t2, 1
  li      t5, K
  blt     t2, t5, vk
  vse32.v v8, (a6)
  vsse32.v v8, (a7), s5
  slli    t1, t0, 2
  add     a2, a2, t1
  add     a6, a6, t1
  mul     t1, t0, s5
  add     a7, a7, t1
  sub     a4, a4, t0
  bnez    a4, vstrip
  addi    a1, a1, K * 4
  addi    a3, a3, P * 4
  addi    a5, a5, 4
  addi    s0, s0, 1
  li      t1, M
  blt     s0, t1, vrow

  // ---- scalar version ----
  li      s0, 0
srow:
  li      s1, 0
scol:
  li      t5, 0
  li      s2, 0
sk:
  li      t0, K
  mul     t0, t0, s0
  add     t0, t0, s2
  slli    t0, t0, 2
  la      t1, mat_a
  add     t0, t0, t1
  lw      t0, 0(t0)
  li      t1, P
  mul     t1, t1, s2
  add     t1, t1, s1
  slli    t1, t1, 2
  la      t2, mat_b
  add     t1, t1, t2
  lw      t1, 0(t1)
  mulw    t0, t0, t1
  addw    t5, t5, t0
  addi    s2, s2, 1
  li      t0, K
  blt     s2, t0, sk
  li      t0, P
  mul     t0, t0, s0
  add     t0, t0, s1
  slli    t0, t0, 2
  la      t1, c_ref
  add     t0, t0, t1
  sw      t5, 0(t0)
  li      t0, M
  mul     t0, t0, s1
  add     t0, t0, s0
  slli    t0, t0, 2
  la      t1, ct_ref
  add     t0, t0, t1
  sw      t5, 0(t0)
  addi    s1, s1, 1
  li      t0, P
  blt     s1, t0, scol
  addi    s0, s0, 1
  li      t0, M
  blt     s0, t0, srow

  CHECK_BUF(c_vec, c_ref, M * P * 4, 1)
  CHECK_BUF(ct_vec, ct_ref, M * P * 4, 2)
  PASS

  .data
  .align 6
mat_a:
  PIP_RAND_INIT(0xa11)
  .rept M * K
  PIP_RAND_NEXT
  .word ((pip_rand >> 4) & 0xfffff) - 0x80000
  .endr
  .align 6
mat_b:
  .rept K * P
  PIP_RAND_NEXT
  .word ((pip_rand >> 9) & 0x3fff) - 0x2000
  .endr
  .bss
  .align 6
c_vec:
  .space M * P * 4
ct_vec:
  .space M * P * 4
c_ref:
  .space M * P * 4
ct_ref:
  .space M * P * 4
