// seg_luma: RGB-to-luma conversion of 200 packed 8-bit RGB pixels, then the grey image written
// back as packed RGB:
//   Y = (77 * R + 150 * G + 29 * B + 128) >> 8;   grey pixel = (Y, Y, Y)
// Vector: vlseg3e8.v splits the pixels into R (v8), G (v9) and B (v10) at e8, m1; the sums are
// formed at 16 bits with vwmulu.vx and vwmaccu.vx, rounded and narrowed with vnsrl.wi;
// vsseg3e8.v writes (Y, Y, Y) from v20..v22 and vse8.v the luma plane. Strip-mined with vsetvli
// (a tail in the last strip). Scalar: the same integer arithmetic. Exit code 1: luma plane
// differs, 2: grey image differs.
#include "pip_test.h"

#define NPIX 200

  .text
  .globl main
main:
  // ---- vector version ----
  la      a1, rgb_in
  la      a2, y_vec
  la      a3, grey_vec
  li      a4, NPIX
  li      t4, 77
  li      t5, 150
  li      t6, 29
vloop:
  vsetvli t0, a4, e8, m1, ta, ma
  vlseg3e8.v v8, (a1)                 // v8 = R, v9 = G, v10 = B
  vwmulu.vx v12, v8, t4               // v12..v13 = 77 * R (e16)
  vwmaccu.vx v12, t5, v9
  vwmaccu.vx v12, t6, v10
  vsetvli zero, zero, e16, m2, ta, ma
  vadd.vi v12, v12, 15
  li      t1, 113
  vadd.vx v12, v12, t1                // + 128 in two steps (immediates are 5 bits)
  vsetvli zero, zero, e8, m1, ta, ma
  vnsrl.wi v20, v12, 8
  vmv.v.v v21, v20
  vmv.v.v v22, v20
  vse8.v  v20, (a2)
  vsseg3e8.v v20, (a3)
  add     a2, a2, t0
  slli    t1, t0, 1
  add     t1, t1, t0
  add     a1, a1, t1
  add     a3, a3, t1
  sub     a4, a4, t0
  bnez    a4, vloop

  // ---- scalar version ----
  la      a1, rgb_in
  la      a2, y_ref
  la      a3, grey_ref
  li      a4, NPIX
sloop:
  lbu     t0, 0(a1)
  lbu     t1, 1(a1)
  lbu     t2, 2(a1)
  li      t3, 77
  mul     t0, t0, t3
  li      t3, 150
  mul     t1, t1, t3
  li      t3, 29
  mul     t2, t2, t3
  add     t0, t0, t1
  add     t0, t0, t2
  addi    t0, t0, 128
  li      t3, 0xffff
  and     t0, t0, t3                  // the vector sum is 16 bits wide (cannot overflow here)
  srli    t0, t0, 8
  sb      t0, 0(a2)
  sb      t0, 0(a3)
  sb      t0, 1(a3)
  sb      t0, 2(a3)
  addi    a1, a1, 3
  addi    a2, a2, 1
  addi    a3, a3, 3
  addi    a4, a4, -1
  bnez    a4, sloop

  CHECK_BUF(y_vec, y_ref, NPIX, 1)
  CHECK_BUF(grey_vec, grey_ref, NPIX * 3, 2)
  PASS

  .data
  .align 6
rgb_in:
  PIP_RAND_INIT(0x26b)
  .rept NPIX * 3
  PIP_RAND_NEXT
  .byte (pip_rand >> 16) & 0xff
  .endr
  .align 6
y_vec:
  .zero NPIX
  .align 6
y_ref:
  .zero NPIX
  .align 6
grey_vec:
  .zero NPIX * 3
  .align 6
grey_ref:
  .zero NPIX * 3
