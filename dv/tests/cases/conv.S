// conv: 2-D convolution of a 12 x 40 int32 image with a 3 x 3 kernel, valid region
// (10 x 38 outputs), followed by a shift and ReLU (the conv test of "Design of a High
// Performance Vector Processor Based on RISC-V Architecture", section 4.1, table 2).
//   out[r][c] = max(0, (sum_ij k[i][j] * img[r + i][c + j]) >> 2), 32-bit wrap-around sums
// Vector: per output row, strips of columns at e32, m2: vmul.vx then eight vmacc.vx on
// unit-stride loads at element offsets, vsra.vi, vmax.vx. Scalar: mulw/addw, sraiw, compare.
// Exit code 1: outputs differ.
#include "pip_test.h"

#define R 12
#define C 40
#define OR (R - 2)
#define OC (C - 2)

  .text
  .globl main
main:
  la      t0, kern
  lw      s0, 0(t0)
  lw      s1, 4(t0)
  lw      s2, 8(t0)
  lw      s3, 12(t0)
  lw      s4, 16(t0)
  lw      s5, 20(t0)
  lw      s6, 24(t0)
  lw      s7, 28(t0)
  lw      s8, 32(t0)
  // ---- vector version ----
  la      a5, img              // top-left input of the row
  la      a3, out_vec
  li      s9, OR
vrow:
  li      a4, OC
  mv      a6, a5
vstrip:
  vsetvli t0, a4, e32, m2, ta, ma
  vle32.v v2, (a6)
  vmul.vx v8, v2, s0
  .irp tap, 1, 2, 3, 4, 5, 6, 7, 8
  addi    t3, a6, ((\tap / 3) * C + (\tap % 3)) * 4
  vle32.v v2, (t3)
  .if \tap == 1
  vmacc.vx v8, s1, v2
  .elseif \tap == 2
  vmacc.vx v8, s2, v2
  .elseif \tap == 3
  vmacc.vx v8, s3, v2
  .elseif \tap == 4
  vmacc.vx v8, s4, v2
  .elseif \tap == 5
  vmacc.vx v8, s5, v2
  .elseif \tap == 6
  vmacc.vx v8, s6, v2
  .elseif \tap == 7
  vmacc.vx v8, s7, v2
  .else
  vmacc.vx v8, s8, v2
  .endif
  .endr
  vsra.vi v8, v8, 2
  vmax.vx v8, v8, zero
  vse32.v v8, (a3)
  slli    t1, t0, 2
  add     a6, a6, t1
  add     a3, a3, t1
  sub     a4, a4, t0
  bnez    a4, vstrip
  addi    a5, a5, C * 4
  addi    s9, s9, -1
  bnez    s9, vrow

  // ---- scalar version ----
  la      a5, img
  la      a3, out_ref
  li      s9, OR
srow:
  li      a4, OC
  mv      a6, a5
scol:
  li      t5, 0
  la      t4, kern
  li      t2, 0                // tap
stap:
  li      t0, 3
  divu    t1, t2, t0           // i
  remu    t0, t2, t0           // j
  li      t6, C
  mul     t1, t1, t6
  add     t1, t1, t0
  slli    t1, t1, 2
  add     t1, t1, a6
  lw      t1, 0(t1)
  lw      t0, 0(t4)
  mulw    t0, t0, t1
  addw    t5, t5, t0
  addi    t4, t4, 4
  addi    t2, t2, 1
  li      t0, 9
  blt     t2, t0, stap
  sraiw   t5, t5, 2
  bgez    t5, 1f
  li      t5, 0
1:
  sw      t5, 0(a3)
  addi    a6, a6, 4
  addi    a3, a3, 4
  addi    a4, a4, -1
  bnez    a4, scol
  addi    a5, a5, C * 4
  addi    s9, s9, -1
  bnez    s9, srow

  CHECK_BUF(out_vec, out_ref, OR * OC * 4, 1)
  PASS

  .data
  .align 6
kern:
  .word -3, 7, -3, 9, 27, 9, -3, 7, -3
  .align 6
img:
  PIP_RAND_INIT(0xc0de)
  .rept R * C
  PIP_RAND_NEXT
  .word ((pip_rand >> 10) & 0x1fff) - 0x1000
  .endr
  .bss
  .align 6
out_vec:
  .space OR * OC * 4
out_ref:
  .space OR * OC * 4
