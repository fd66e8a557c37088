// perm: directed permutation, reduction and mask instructions of "RISC-V "V" Vector Extension 1.0",
// sections 14.1, 14.2, 15.2 to 15.9 and 16: integer reductions (single-width and widening),
// vcpop.m, vfirst.m, vmsbf/vmsif/vmsof, viota.m, vmv.x.s, slides (vx, vi, slide1), vrgather (vv,
// vx, vi), vrgatherei16, vcompress and whole-register moves. At every legal SEW and LMUL with the
// three policy settings of int_arith; about half masked by a random v0. Gather indices are random
// values modulo VLMAX + 3, so some are out of range. The results are checked through the trace
// against Spike; the program has no self-check of its own.
#include "pip_test.h"

.macro PCFG sew, lmul, ll, tp, mp, full
  PIP_SET_VL \sew, \lmul, \tp, \mp, \full
  vl8re8.v v16, (a2)
  vsetvli t5, zero, e\sew, \lmul, \tp, \mp
  addi    t4, t5, 3               // VLMAX + 3
  vsetvli zero, t0, e\sew, \lmul, \tp, \mp
  vremu.vx v16, v16, t4
  PIP_RAND_NEXT
  li      t1, (pip_rand & 0xf)
  vredsum.vs v24, v8, v16
  vredand.vs v24, v8, v16, v0.t
  vredor.vs v24, v8, v16
  vredxor.vs v24, v8, v16, v0.t
  vredminu.vs v24, v8, v16
  vredmin.vs v24, v8, v16, v0.t
  vredmaxu.vs v24, v8, v16, v0.t
  vredmax.vs v24, v8, v16
  .if \sew < 64
  vwredsumu.vs v24, v8, v16, v0.t
  vwredsum.vs v24, v8, v16
  .endif
  vcpop.m t5, v3
  vcpop.m t5, v3, v0.t
  vfirst.m t5, v3
  vfirst.m t5, v3, v0.t
  vmsbf.m v2, v3
  vmsif.m v2, v3, v0.t
  vmsof.m v2, v3
  vmsbf.m v2, v4, v0.t
  viota.m v24, v3, v0.t
  viota.m v24, v3
  vmv.x.s t5, v8
  vslideup.vx v24, v8, t1
  vslideup.vi v24, v8, 3, v0.t
  vslidedown.vx v24, v8, t1, v0.t
  vslidedown.vi v24, v16, 5
  vslide1up.vx v24, v8, t4
  vslide1down.vx v24, v8, t4, v0.t
  vrgather.vv v24, v8, v16
  vrgather.vv v24, v8, v16, v0.t
  vrgather.vx v24, v8, t1
  vrgather.vi v24, v8, 2, v0.t
  .if (\sew != 8) || (\ll != 3)
  vrgatherei16.vv v24, v8, v16, v0.t
  .endif
  vcompress.vm v24, v8, v3
.endm

  .text
  .globl main
main:
  la      a1, operands
  vl8re8.v v8, (a1)
  csrr    t0, vlenb
  slli    t0, t0, 3
  add     a2, a1, t0              // second operand group, reloaded per configuration
  add     a1, a2, t0
  vl1re8.v v0, (a1)
  csrr    t0, vlenb
  add     a1, a1, t0
  vl1re8.v v3, (a1)
  vsetvli t0, zero, e8, m1, ta, ma
  vmv.v.i v4, 0                   // all-zero mask: vmsbf sets every body bit
  PIP_RAND_INIT(0x9e7)
  PIP_FOR_EACH_VTYPE PCFG, tu, mu, 0
  PIP_FOR_EACH_VTYPE PCFG, ta, ma, 0
  PIP_FOR_EACH_VTYPE PCFG, tu, ma, 1
  vmv1r.v v1, v8
  vmv2r.v v4, v16
  vmv4r.v v12, v8
  vmv8r.v v24, v16
  PASS

  .data
  .align 6
operands:
  PIP_RAND_INIT(0x77f)
  .rept (8 + 8 + 1 + 1) * 64 / 4
  PIP_RAND_NEXT
  .word ((pip_rand << 2) ^ (pip_rand >> 9)) & 0xffffffff
  .endr
