// ldst_seg: segment loads and stores at every NF (2 .. 8) and EEW (8 .. 64), at LMUL 1, at
// fractional LMUL, and at LMUL 2 and 4 where EMUL x NF <= 8: unit-stride, strided (stride of a
// segment plus one element), indexed unordered and ordered (offsets of the segments in reverse
// order), fault-only-first, masked (v0 = 0xa5 pattern, mask undisturbed) and with vstart = 1
// on loads; vl = VLMAX - 1 (a tail in every field group). Every store writes a region of its
// own (unit-stride at +0, masked at +0x200, indexed at +0x400, strided at +0x600), so the
// final memory image holds each store's result.
// There is no self-check: the program is checked by the comparison of every VRF write and of
// the final memory image, model against Spike and RTL against the model.
#include "pip_test.h"

#define REGION 0x1000

// One combination: NF fields of EEW bits at LMUL lmul; ixeew: EEW of the index elements
// (large enough for the segment offsets); k: number of the store region.
.macro SEG_CASE nf, eew, lmul, ixeew, k
  vsetvli t0, zero, e\eew, \lmul, tu, mu
  addi    t3, t0, -1
  vsetvli t0, t3, e\eew, \lmul, tu, mu
  li      t1, (\nf * \eew / 8)              // bytes per segment
  la      a1, src
  li      a2, \k * REGION
  la      t2, dst
  add     a2, a2, t2
  // unit-stride, then the same fields stored
  vlseg\nf\()e\eew\().v v8, (a1)
  vsseg\nf\()e\eew\().v v8, (a2)
  // strided: a segment plus one element apart
  addi    t4, t1, \eew / 8
  vlsseg\nf\()e\eew\().v v8, (a1), t4
  addi    a3, a2, 0x600
  vssseg\nf\()e\eew\().v v8, (a3), t4
  // indexed: segment i at offset (vl - 1 - i) * segment bytes
  vsetvli zero, t0, e\ixeew, m8, ta, ma
  vid.v   v24
  vrsub.vx v24, v24, t3
  vmul.vx v24, v24, t1
  vsetvli zero, t0, e\eew, \lmul, tu, mu
  vluxseg\nf\()ei\ixeew\().v v8, (a1), v24
  addi    a3, a2, 0x400
  vsoxseg\nf\()ei\ixeew\().v v8, (a3), v24
  vloxseg\nf\()ei\ixeew\().v v8, (a1), v24, v0.t
  vsuxseg\nf\()ei\ixeew\().v v8, (a3), v24, v0.t
  // fault-only-first (no fault here), masked, and a restart at vstart = 1
  addi    a4, a1, 64
  vlseg\nf\()e\eew\()ff.v v8, (a4)
  addi    a4, a1, 128
  vlseg\nf\()e\eew\().v v8, (a4), v0.t
  csrwi   vstart, 1
  vlsseg\nf\()e\eew\().v v8, (a1), t1, v0.t
  csrwi   vstart, 1
  vlseg\nf\()e\eew\().v v8, (a4)
  addi    a3, a2, 0x200
  vsseg\nf\()e\eew\().v v8, (a3), v0.t
.endm

  .text
  .globl main
main:
  li      t0, 0xa5
  vsetvli zero, zero, e8, m1, ta, ma
  li      t1, -1
  vsetvli zero, t1, e8, m1, ta, ma
  vmv.v.x v0, t0
  SEG_CASE 2, 8, m1, 16, 0
  SEG_CASE 3, 8, m1, 16, 1
  SEG_CASE 4, 8, m1, 16, 2
  SEG_CASE 5, 8, m1, 16, 3
  SEG_CASE 6, 8, m1, 16, 4
  SEG_CASE 7, 8, m1, 16, 5
  SEG_CASE 8, 8, m1, 16, 6
  SEG_CASE 2, 16, m1, 16, 7
  SEG_CASE 3, 16, m1, 16, 8
  SEG_CASE 4, 16, m1, 16, 9
  SEG_CASE 5, 16, m1, 16, 10
  SEG_CASE 6, 16, m1, 16, 11
  SEG_CASE 7, 16, m1, 16, 12
  SEG_CASE 8, 16, m1, 16, 13
  SEG_CASE 2, 32, m1, 32, 14
  SEG_CASE 3, 32, m1, 32, 15
  SEG_CASE 4, 32, m1, 32, 16
  SEG_CASE 5, 32, m1, 32, 17
  SEG_CASE 6, 32, m1, 32, 18
  SEG_CASE 7, 32, m1, 32, 19
  SEG_CASE 8, 32, m1, 32, 20
  SEG_CASE 2, 64, m1, 64, 21
  SEG_CASE 3, 64, m1, 64, 22
  SEG_CASE 4, 64, m1, 64, 23
  SEG_CASE 5, 64, m1, 64, 24
  SEG_CASE 6, 64, m1, 64, 25
  SEG_CASE 7, 64, m1, 64, 26
  SEG_CASE 8, 64, m1, 64, 27
  SEG_CASE 8, 8, mf2, 16, 28
  SEG_CASE 3, 16, mf2, 16, 29
  SEG_CASE 4, 8, m2, 16, 30
  SEG_CASE 3, 32, m2, 32, 31
  SEG_CASE 2, 16, m4, 16, 32
  SEG_CASE 2, 64, m4, 64, 33
  PASS

  .data
  .align 6
src:
  PIP_RAND_INIT(0x5e9)
  .rept 4096 / 4
  PIP_RAND_NEXT
  .word pip_rand
  .endr
  .align 12
dst:
  .zero 34 * REGION
