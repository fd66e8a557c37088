// fft32: 32-point complex radix-2 decimation-in-time FFT in FP32 (the 32-point complex FFT of
// "ASIC Design of a Shared Vector Coprocessor for Multicores", section IV).
// Vector: bit-reversal permutation by an indexed load with offsets built from vid.v; each
// stage computes the 16 butterflies' indices from vid.v, gathers operands and twiddles with
// vluxei32, forms t = w * b with vfmul/vfnmsac/vfmacc, a +- t with vfadd/vfsub, and scatters
// with vsoxei32/vsuxei32; strip-mined at e32, m2. Scalar: the same operations in the same
// order (fmul.s, fnmsub.s, fmadd.s, fadd.s, fsub.s), so results agree bit for bit.
// Exit code 1: real parts differ, 2: imaginary parts differ.
#include "pip_test.h"

#define N 32
#define LOG2N 5

  .text
  .globl main
main:
  csrwi   frm, 0
  // ---- vector version: bit-reversed copy of x into y ----
  li      a0, N
  la      a1, xr
  la      a2, yr
  la      a3, xi
  la      a4, yi
  li      s5, 0
brloop:
  vsetvli t0, a0, e32, m4, ta, ma
  vid.v   v4
  vadd.vx v4, v4, s5
  vmv.v.i v8, 0
  .irp b, 0, 1, 2, 3, 4
  vsrl.vi v12, v4, \b
  vand.vi v12, v12, 1
  vsll.vi v12, v12, LOG2N - 1 - \b
  vor.vv  v8, v8, v12
  .endr
  vsll.vi v8, v8, 2
  vluxei32.v v16, (a1), v8
  vse32.v v16, (a2)
  vluxei32.v v16, (a3), v8
  vse32.v v16, (a4)
  slli    t1, t0, 2
  add     a2, a2, t1
  add     a4, a4, t1
  add     s5, s5, t0
  sub     a0, a0, t0
  bnez    a0, brloop

  // ---- vector version: stages ----
  la      a1, yr
  la      a2, yi
  la      a3, wr
  la      a4, wi
  li      s0, 0
vstage:
  addi    s1, s0, 1
  li      s2, 1
  sll     s2, s2, s0
  slli    s4, s2, 2             // m elements in bytes
  addi    s2, s2, -1
  li      s3, LOG2N - 1
  sub     s3, s3, s0
  li      a0, N / 2
  li      s5, 0
vbfly:
  vsetvli t0, a0, e32, m2, ta, ma
  vid.v   v2
  vadd.vx v2, v2, s5
  vsrl.vx v4, v2, s0
  vsll.vx v4, v4, s1
  vand.vx v6, v2, s2
  vadd.vv v4, v4, v6
  vsll.vx v8, v6, s3
  vsll.vi v8, v8, 2
  vsll.vi v4, v4, 2
  vadd.vx v6, v4, s4
  vluxei32.v v10, (a1), v4      // ar
  vluxei32.v v12, (a2), v4      // ai
  vluxei32.v v14, (a1), v6      // br
  vluxei32.v v16, (a2), v6      // bi
  vluxei32.v v18, (a3), v8      // wr
  vluxei32.v v20, (a4), v8      // wi
  vfmul.vv v22, v18, v14
  vfnmsac.vv v22, v20, v16      // tr = wr br - wi bi
  vfmul.vv v24, v18, v16
  vfmacc.vv v24, v20, v14       // ti = wr bi + wi br
  vfadd.vv v28, v10, v22
  vfsub.vv v30, v10, v22
  vsoxei32.v v28, (a1), v4
  vsuxei32.v v30, (a1), v6
  vfadd.vv v28, v12, v24
  vfsub.vv v30, v12, v24
  vsoxei32.v v28, (a2), v4
  vsuxei32.v v30, (a2), v6
  add     s5, s5, t0
  sub     a0, a0, t0
  bnez    a0, vbfly
  addi    s0, s0, 1
  li      t1, LOG2N
  blt     s0, t1, vstage

  // ---- scalar version: bit-reversed copy ----
  li      s5, 0
srev:
  li      t0, 0
  li      t1, 0
srbit:
  srl     t2, s5, t1
  andi    t2, t2, 1
  li      t3, LOG2N - 1
  sub     t3, t3, t1
  sll     t2, t2, t3
  or      t0, t0, t2
  addi    t1, t1, 1
  li      t3, LOG2N
  blt     t1, t3, srbit
  slli    t0, t0, 2
  slli    t1, s5, 2
  la      t2, xr
  add     t2, t2, t0
  lw      t3, 0(t2)
  la      t2, sr
  add     t2, t2, t1
  sw      t3, 0(t2)
  la      t2, xi
  add     t2, t2, t0
  lw      t3, 0(t2)
  la      t2, si
  add     t2, t2, t1
  sw      t3, 0(t2)
  addi    s5, s5, 1
  li      t0, N
  blt     s5, t0, srev

  // ---- scalar version: stages ----
  li      s0, 0
sstage:
  li      s5, 0
sbfly:
  srl     t0, s5, s0
  addi    t1, s0, 1
  sll     t0, t0, t1
  li      t1, 1
  sll     t1, t1, s0
  addi    t2, t1, -1
  and     t2, s5, t2
  add     t0, t0, t2
  slli    a6, t0, 2             // top offset
  slli    t1, t1, 2
  add     a7, a6, t1            // bottom offset
  li      t1, LOG2N - 1
  sub     t1, t1, s0
  sll     t2, t2, t1
  slli    t2, t2, 2
  la      t0, wr
  add     t0, t0, t2
  flw     fs0, 0(t0)            // wr
  la      t0, wi
  add     t0, t0, t2
  flw     fs1, 0(t0)            // wi
  la      t0, sr
  add     t1, t0, a6
  flw     fs2, 0(t1)            // ar
  add     t1, t0, a7
  flw     fs3, 0(t1)            // br
  la      t0, si
  add     t1, t0, a6
  flw     fs4, 0(t1)            // ai
  add     t1, t0, a7
  flw     fs5, 0(t1)            // bi
  fmul.s  ft0, fs0, fs3
  fnmsub.s ft0, fs1, fs5, ft0   // tr
  fmul.s  ft1, fs0, fs5
  fmadd.s ft1, fs1, fs3, ft1    // ti
  fadd.s  ft2, fs2, ft0
  fsub.s  ft3, fs2, ft0
  fadd.s  ft4, fs4, ft1
  fsub.s  ft5, fs4, ft1
  la      t0, sr
  add     t1, t0, a6
  fsw     ft2, 0(t1)
  add     t1, t0, a7
  fsw     ft3, 0(t1)
  la      t0, si
  add     t1, t0, a6
  fsw     ft4, 0(t1)
  add     t1, t0, a7
  fsw     ft5, 0(t1)
  addi    s5, s5, 1
  li      t0, N / 2
  blt     s5, t0, sbfly
  addi    s0, s0, 1
  li      t0, LOG2N
  blt     s0, t0, sstage

  CHECK_BUF(yr, sr, N * 4, 1)
  CHECK_BUF(yi, si, N * 4, 2)
  PASS

  .data
  .align 6
// Twiddles W^k = exp(-2 pi i k / 32), k = 0..15, FP32 bit patterns
wr:
  .word 0x3f800000, 0x3f7b14be, 0x3f6c835e, 0x3f54db31, 0x3f3504f3, 0x3f0e39da, 0x3ec3ef15
  .word 0x3e47c5c2, 0x00000000, 0xbe47c5c2, 0xbec3ef15, 0xbf0e39da, 0xbf3504f3, 0xbf54db31
  .word 0xbf6c835e, 0xbf7b14be
wi:
  .word 0x80000000, 0xbe47c5c2, 0xbec3ef15, 0xbf0e39da, 0xbf3504f3, 0xbf54db31, 0xbf6c835e
  .word 0xbf7b14be, 0xbf800000, 0xbf7b14be, 0xbf6c835e, 0xbf54db31, 0xbf3504f3, 0xbf0e39da
  .word 0xbec3ef15, 0xbe47c5c2
  .align 6
// Samples: random sign, magnitude in [1/8, 2)
xr:
  PIP_RAND_INIT(0xf32)
  .rept N
  PIP_RAND_NEXT
  .word PIP_RAND_F32(12, 0x7c, 24, 3, 3)
  .endr
xi:
  .rept N
  PIP_RAND_NEXT
  .word PIP_RAND_F32(12, 0x7c, 24, 3, 3)
  .endr
  .bss
  .align 6
yr:
  .space N * 4
yi:
  .space N * 4
sr:
  .space N * 4
si:
  .space N * 4
