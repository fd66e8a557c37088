// seg_transpose: transpose of 4 x 4 FP32 matrices with segment stores and loads.
//   vle32.v loads the four rows of A into v1..v4 (e32, m1, vl = 4); vsseg4e32.v v1 writes
//   segment i = (A[0][i], A[1][i], A[2][i], A[3][i]), which is row i of the transpose T.
//   vlseg4e32.v v8 reads T back into its columns v8..v11 (the rows of A again), stored with
//   vse32.v; vlsseg2e32.v with a 16-byte stride reads the first two columns of A.
// Scalar: the transpose by element moves. Exit code 1: T differs, 2: A read back through T
// differs, 3: the strided segment load differs.
#include "pip_test.h"

#define N 4

  .text
  .globl main
main:
  // ---- vector version ----
  li      t0, N
  vsetvli t0, t0, e32, m1, ta, ma
  la      a1, a_in
  vle32.v v1, (a1)
  addi    a1, a1, 16
  vle32.v v2, (a1)
  addi    a1, a1, 16
  vle32.v v3, (a1)
  addi    a1, a1, 16
  vle32.v v4, (a1)
  la      a2, t_vec
  vsseg4e32.v v1, (a2)
  vlseg4e32.v v8, (a2)
  la      a3, a_back
  vse32.v v8, (a3)
  addi    a3, a3, 16
  vse32.v v9, (a3)
  addi    a3, a3, 16
  vse32.v v10, (a3)
  addi    a3, a3, 16
  vse32.v v11, (a3)
  // columns 0 and 1 of A: segment i = (A[i][0], A[i][1]) at stride 16 bytes
  la      a1, a_in
  li      t1, 16
  vlsseg2e32.v v16, (a1), t1
  la      a3, col_vec
  vse32.v v16, (a3)
  addi    a3, a3, 16
  vse32.v v17, (a3)

  // ---- scalar version ----
  la      a1, a_in
  la      a2, t_ref
  li      t2, 0                       // row r
srow:
  li      t3, 0                       // column c
scol:
  slli    t4, t2, 4
  slli    t5, t3, 2
  add     t4, t4, t5
  add     t4, t4, a1
  lw      t6, 0(t4)                   // A[r][c]
  slli    t4, t3, 4
  slli    t5, t2, 2
  add     t4, t4, t5
  add     t4, t4, a2
  sw      t6, 0(t4)                   // T[c][r]
  addi    t3, t3, 1
  li      t4, N
  blt     t3, t4, scol
  addi    t2, t2, 1
  blt     t2, t4, srow
  // columns 0 and 1 of A, scalar: col_ref[0][r] = A[r][0], col_ref[1][r] = A[r][1]
  la      a3, col_ref
  li      t2, 0
scolumn:
  slli    t4, t2, 4
  add     t4, t4, a1
  lw      t5, 0(t4)
  lw      t6, 4(t4)
  slli    t3, t2, 2
  add     t3, t3, a3
  sw      t5, 0(t3)
  sw      t6, 16(t3)
  addi    t2, t2, 1
  li      t4, N
  blt     t2, t4, scolumn

  CHECK_BUF(t_vec, t_ref, N * N * 4, 1)
  CHECK_BUF(a_back, a_in, N * N * 4, 2)
  CHECK_BUF(col_vec, col_ref, 2 * N * 4, 3)
  PASS

  .data
  .align 6
a_in:
  PIP_RAND_INIT(0x7a5)
  .rept N * N
  PIP_RAND_NEXT
  .word PIP_RAND_F32(19, 0x7b, 20, 3, 0)
  .endr
  .align 6
t_vec:
  .zero N * N * 4
  .align 6
t_ref:
  .zero N * N * 4
  .align 6
a_back:
  .zero N * N * 4
  .align 6
col_vec:
  .zero 2 * N * 4
  .align 6
col_ref:
  .zero 2 * N * 4
