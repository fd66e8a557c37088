// ldst_stride_index: directed strided and indexed loads and stores of "RISC-V "V" Vector
// Extension 1.0", sections 7.5, 7.6. At every legal SEW and LMUL, with three policy and vl
// settings: vlse/vsse with positive, negative and zero strides, masked and unmasked;
// vluxei/vloxei and vsuxei with EEW = SEW indices that are a permutation (13 i mod 2^k,
// scaled to elements), and vsoxei with duplicate indices (13 i mod 16), whose element order
// decides the memory content. Then index EEW different from SEW (8, 16, 64 at SEW 32).
// The results are checked through the trace (registers and the final memory image) against
// Spike; the program has no self-check of its own.
#include "pip_test.h"

// a1: source, a2: high end of the source, a3: store area (advances)
.macro SCFG sew, lmul, ll, tp, mp, full
  PIP_SET_VL \sew, \lmul, \tp, \mp, \full
  li      t4, 3 * \sew / 8
  li      t5, -5 * \sew / 8
  vlse\sew\().v v8, (a1), t4
  vlse\sew\().v v16, (a2), t5, v0.t
  vlse\sew\().v v24, (a1), zero
  PIP_VSTART 1
  vlse\sew\().v v16, (a1), t4, v0.t
  csrr    t6, vlenb
  slli    t6, t6, 5            // 4 x 8 registers: room for the strided stores
  add     a4, a3, t6
  vsse\sew\().v v8, (a3), t4, v0.t
  vsse\sew\().v v16, (a4), t5
  PIP_VSTART 2
  vsse\sew\().v v24, (a3), t4
  add     a3, a4, t6
  // indices: a permutation of [0, 2^k) scaled to elements
  vid.v   v24
  li      t6, 13
  vmul.vx v24, v24, t6
  .if \sew == 8
  li      t6, 255
  .else
  li      t6, 1023
  .endif
  vand.vx v24, v24, t6
  .if \sew == 16
  vsll.vi v24, v24, 1
  .elseif \sew == 32
  vsll.vi v24, v24, 2
  .elseif \sew == 64
  vsll.vi v24, v24, 3
  .endif
  vluxei\sew\().v v8, (a1), v24
  vloxei\sew\().v v16, (a1), v24, v0.t
  PIP_VSTART 1
  vluxei\sew\().v v8, (a1), v24, v0.t
  .if (\sew != 8) || (\ll != 3)
  vsuxei\sew\().v v8, (a3), v24
  .endif
  li      t6, 15 * (\sew / 8)
  vand.vx v24, v24, t6
  vsoxei\sew\().v v16, (a3), v24, v0.t
  PIP_VSTART 1
  vsoxei\sew\().v v8, (a3), v24
  li      t6, 8192
  add     a3, a3, t6
.endm

  .text
  .globl main
main:
  la      a1, src
  csrr    t0, vlenb
  add     t0, a1, t0
  vl1re8.v v0, (t0)
  li      t0, 8192 - 64
  add     a2, a1, t0
  la      a3, dst
  PIP_FOR_EACH_VTYPE SCFG, tu, mu, 0
  PIP_FOR_EACH_VTYPE SCFG, ta, ma, 0
  PIP_FOR_EACH_VTYPE SCFG, tu, ma, 1

  // index EEW 8, 16, 64 with data SEW 32
  li      t1, 100
  vsetvli t0, t1, e8, mf4, ta, ma
  vid.v   v4
  vsll.vi v4, v4, 2            // byte offsets 4 i (i < 64 at most)
  vsetvli zero, zero, e16, mf2, ta, ma
  vzext.vf2 v5, v4
  vsetvli zero, zero, e64, m2, ta, ma
  vzext.vf8 v6, v4
  vsetvli zero, zero, e32, m1, tu, mu
  vluxei8.v v8, (a2), v4
  vloxei16.v v9, (a1), v5, v0.t
  vluxei64.v v10, (a1), v6
  vsuxei8.v v8, (a3), v4, v0.t
  vsoxei16.v v9, (a3), v5
  vsuxei64.v v10, (a3), v6, v0.t
  PASS

  .data
  .align 12
src:
  PIP_RAND_INIT(0x3c3)
  .rept 4096
  PIP_RAND_NEXT
  .word ((pip_rand << 5) ^ (pip_rand >> 7)) & 0xffffffff
  .endr
  .section .noinit, "aw", @nobits
  .align 12
dst:
  .space 0x90000
