// fft: 64-point complex radix-2 decimation-in-time FFT in Q15 fixed point (the fft test of
// "Design of a High Performance Vector Processor Based on RISC-V Architecture", section 4.1,
// table 2). Each stage scales by 1/2, so the output is X[k] / 64.
// Vector: the bit-reversal permutation is an indexed load with offsets built from vid.v;
// each stage computes all 32 butterflies' indices from vid.v, gathers operands and twiddles
// with vluxei16, multiplies with vsmul, adds with vssub/vsadd and halves with vaadd/vasub
// (vxrm = rnu), and scatters with vsoxei16/vsuxei16; strip-mined at e16, m2.
// Scalar: the same stages with the fixed-point operations written out. Exit code 1: real
// parts differ, 2: imaginary parts differ.
#include "pip_test.h"

#define N 64
#define LOG2N 6

// r = min(max(r, -32768), 32767)
.macro CLAMP16 r, tmp
  li      \tmp, 32767
  ble     \r, \tmp, .Lhi\@
  mv      \r, \tmp
.Lhi\@:
  li      \tmp, -32768
  bge     \r, \tmp, .Llo\@
  mv      \r, \tmp
.Llo\@:
.endm
// rd = vsmul(a, b) at SEW 16 with rounding to nearest up
.macro SMUL16 rd, a, b, tmp
  mul     \rd, \a, \b
  li      \tmp, 0x4000
  add     \rd, \rd, \tmp
  srai    \rd, \rd, 15
  CLAMP16 \rd, \tmp
.endm

  .text
  .globl main
main:
  csrwi   vxrm, 0
  // ---- vector version: bit-reversed copy of x into y ----
  li      a0, N
  la      a1, xr
  la      a2, yr
  la      a3, xi
  la      a4, yi
  li      s5, 0                 // element base of the strip
brloop:
  vsetvli t0, a0, e16, m4, ta, ma
  vid.v   v4
  vadd.vx v4, v4, s5
  vmv.v.i v8, 0
  .irp b, 0, 1, 2, 3, 4, 5
  vsrl.vi v12, v4, \b
  vand.vi v12, v12, 1
  vsll.vi v12, v12, LOG2N - 1 - \b
  vor.vv  v8, v8, v12
  .endr
  vsll.vi v8, v8, 1
  vluxei16.v v16, (a1), v8
  vse16.v v16, (a2)
  vluxei16.v v16, (a3), v8
  vse16.v v16, (a4)
  slli    t1, t0, 1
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
  li      s0, 0                 // stage s
vstage:
  addi    s1, s0, 1             // s + 1
  li      s2, 1
  sll     s2, s2, s0
  slli    s4, s2, 1             // 2 m bytes: offset of the bottom element
  addi    s2, s2, -1            // m - 1
  li      s3, LOG2N - 1
  sub     s3, s3, s0            // twiddle index shift
  li      a0, N / 2
  li      s5, 0
vbfly:
  vsetvli t0, a0, e16, m2, ta, ma
  vid.v   v2
  vadd.vx v2, v2, s5            // butterfly b
  vsrl.vx v4, v2, s0            // group
  vsll.vx v4, v4, s1
  vand.vx v6, v2, s2            // j
  vadd.vv v4, v4, v6            // top index
  vsll.vx v8, v6, s3
  vsll.vi v8, v8, 1             // twiddle offset
  vsll.vi v4, v4, 1             // top offset
  vadd.vx v6, v4, s4            // bottom offset
  vluxei16.v v10, (a1), v4
  vluxei16.v v12, (a2), v4
  vluxei16.v v14, (a1), v6
  vluxei16.v v16, (a2), v6
  vluxei16.v v18, (a3), v8
  vluxei16.v v20, (a4), v8
  vsmul.vv v22, v18, v14
  vsmul.vv v26, v20, v16
  vssub.vv v22, v22, v26        // tr = wr br - wi bi
  vsmul.vv v24, v18, v16
  vsmul.vv v26, v20, v14
  vsadd.vv v24, v24, v26        // ti = wr bi + wi br
  vaadd.vv v28, v10, v22
  vasub.vv v30, v10, v22
  vsoxei16.v v28, (a1), v4
  vsuxei16.v v30, (a1), v6
  vaadd.vv v28, v12, v24
  vasub.vv v30, v12, v24
  vsoxei16.v v28, (a2), v4
  vsuxei16.v v30, (a2), v6
  add     s5, s5, t0
  sub     a0, a0, t0
  bnez    a0, vbfly
  addi    s0, s0, 1
  li      t1, LOG2N
  blt     s0, t1, vstage

  // ---- scalar version: bit-reversed copy ----
  li      s5, 0
srev:
  li      t0, 0                 // reversed index
  li      t1, 0                 // bit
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
  slli    t0, t0, 1
  slli    t1, s5, 1
  la      t2, xr
  add     t2, t2, t0
  lh      t3, 0(t2)
  la      t2, sr
  add     t2, t2, t1
  sh      t3, 0(t2)
  la      t2, xi
  add     t2, t2, t0
  lh      t3, 0(t2)
  la      t2, si
  add     t2, t2, t1
  sh      t3, 0(t2)
  addi    s5, s5, 1
  li      t0, N
  blt     s5, t0, srev

  // ---- scalar version: stages ----
  li      s0, 0
sstage:
  li      s5, 0
sbfly:
  srl     t0, s5, s0            // group
  addi    t1, s0, 1
  sll     t0, t0, t1
  li      t1, 1
  sll     t1, t1, s0            // m
  addi    t2, t1, -1
  and     t2, s5, t2            // j
  add     t0, t0, t2            // top index
  slli    a6, t0, 1             // top offset
  slli    t1, t1, 1
  add     a7, a6, t1            // bottom offset
  li      t1, LOG2N - 1
  sub     t1, t1, s0
  sll     t2, t2, t1
  slli    t2, t2, 1             // twiddle offset
  la      t0, wr
  add     t0, t0, t2
  lh      s6, 0(t0)             // wr
  la      t0, wi
  add     t0, t0, t2
  lh      s7, 0(t0)             // wi
  la      t0, sr
  add     t1, t0, a6
  lh      s8, 0(t1)             // ar
  add     t1, t0, a7
  lh      s9, 0(t1)             // br
  la      t0, si
  add     t1, t0, a6
  lh      s10, 0(t1)            // ai
  add     t1, t0, a7
  lh      s11, 0(t1)            // bi
  SMUL16  a0, s6, s9, t3
  SMUL16  a1, s7, s11, t3
  sub     a0, a0, a1
  CLAMP16 a0, t3                // tr
  SMUL16  a2, s6, s11, t3
  SMUL16  a3, s7, s9, t3
  add     a2, a2, a3
  CLAMP16 a2, t3                // ti
  add     t4, s8, a0
  addi    t4, t4, 1
  srai    t4, t4, 1
  sub     t5, s8, a0
  addi    t5, t5, 1
  srai    t5, t5, 1
  la      t0, sr
  add     t1, t0, a6
  sh      t4, 0(t1)
  add     t1, t0, a7
  sh      t5, 0(t1)
  add     t4, s10, a2
  addi    t4, t4, 1
  srai    t4, t4, 1
  sub     t5, s10, a2
  addi    t5, t5, 1
  srai    t5, t5, 1
  la      t0, si
  add     t1, t0, a6
  sh      t4, 0(t1)
  add     t1, t0, a7
  sh      t5, 0(t1)
  addi    s5, s5, 1
  li      t0, N / 2
  blt     s5, t0, sbfly
  addi    s0, s0, 1
  li      t0, LOG2N
  blt     s0, t0, sstage

  CHECK_BUF(yr, sr, N * 2, 1)
  CHECK_BUF(yi, si, N * 2, 2)
  PASS

  .data
  .align 6
// Twiddles W^k = exp(-2 pi i k / 64), k = 0..31, in Q15
wr:
  .hword 32767, 32610, 32138, 31357, 30274, 28899, 27246, 25330
  .hword 23170, 20788, 18205, 15447, 12540, 9512, 6393, 3212
  .hword 0, -3212, -6393, -9512, -12540, -15447, -18205, -20788
  .hword -23170, -25330, -27246, -28899, -30274, -31357, -32138, -32610
wi:
  .hword 0, -3212, -6393, -9512, -12540, -15447, -18205, -20788
  .hword -23170, -25330, -27246, -28899, -30274, -31357, -32138, -32610
  .hword -32768, -32610, -32138, -31357, -30274, -28899, -27246, -25330
  .hword -23170, -20788, -18205, -15447, -12540, -9512, -6393, -3212
  .align 6
xr:
  PIP_RAND_INIT(0xff7)
  .rept N
  PIP_RAND_NEXT
  .hword ((pip_rand >> 8) & 0xffff) - 0x8000
  .endr
xi:
  .rept N
  PIP_RAND_NEXT
  .hword ((pip_rand >> 8) & 0xffff) - 0x8000
  .endr
  .bss
  .align 6
yr:
  .space N * 2
yi:
  .space N * 2
sr:
  .space N * 2
si:
  .space N * 2
