// int_arith: directed integer arithmetic of "RISC-V "V" Vector Extension 1.0", sections 11
// and 12 (single-width and widening add/subtract, carry, logic, shifts, narrowing shifts,
// compares, min/max, multiply, divide, merge and move, extension, fixed-point saturating,
// averaging, fractional multiply, scaling shifts and narrowing clips), plus mask-register
// logic (section 15.1), vid.v and vmv.s.x, at every legal SEW (8..64) and LMUL (1/8..8).
// Every configuration runs three times: tu/mu with a tail (vl = 3/4 VLMAX - 1), ta/ma with
// a tail, and tu/ma at vl = VLMAX; vxrm steps through all four modes; about half of the
// instructions are masked by random v0. Operands: v8 and v16 groups (random), v0 and v3
// (random masks). The results are checked through the trace against Spike; the program
// itself only checks vl = 0 (exit code 1: a vl = 0 instruction changed its destination).
// Spike raises illegal instruction for arithmetic with vstart != 0, which RVV 1.0 section
// 3.7 permits, so vstart is covered in the memory programs only.
#include "pip_test.h"

.macro OPS sew, ll
  vadd.vv v24, v8, v16
  vadd.vx v24, v8, t1, v0.t
  vadd.vi v24, v16, -7
  vsub.vv v24, v8, v16, v0.t
  vsub.vx v24, v16, t1
  vrsub.vi v24, v8, 5, v0.t
  vand.vv v24, v8, v16
  vor.vx  v24, v8, t1, v0.t
  vxor.vi v24, v16, -1
  vsll.vv v24, v8, v16, v0.t
  vsll.vi v24, v8, 3
  vsrl.vx v24, v16, t2
  vsra.vv v24, v8, v16
  vsra.vi v24, v16, 5, v0.t
  vmseq.vv v2, v8, v16
  vmsne.vx v2, v8, t1, v0.t
  vmsltu.vv v2, v8, v16, v0.t
  vmslt.vx v2, v16, t1
  vmsleu.vi v2, v8, 7
  vmsle.vv v2, v8, v16, v0.t
  vmsgtu.vx v2, v8, t1
  vmsgt.vi v2, v16, -3, v0.t
  vminu.vv v24, v8, v16
  vmin.vx v24, v8, t1, v0.t
  vmaxu.vx v24, v16, t1
  vmax.vv v24, v8, v16, v0.t
  vmerge.vvm v24, v8, v16, v0
  vmerge.vxm v24, v8, t1, v0
  vmerge.vim v24, v16, 9, v0
  vmv.v.v v24, v8
  vmv.v.x v24, t1
  vmv.v.i v24, -11
  vadc.vvm v24, v8, v16, v0
  vadc.vxm v24, v16, t1, v0
  vmadc.vvm v2, v8, v16, v0
  vmadc.vx v2, v8, t1
  vsbc.vvm v24, v8, v16, v0
  vmsbc.vv v2, v8, v16
  vsaddu.vv v24, v8, v16, v0.t
  vsaddu.vi v24, v8, 15
  vsadd.vx v24, v16, t1
  vssubu.vv v24, v8, v16
  vssub.vx v24, v8, t1, v0.t
  vaaddu.vv v24, v8, v16
  vaadd.vx v24, v16, t1, v0.t
  vasubu.vx v24, v8, t1
  vasub.vv v24, v8, v16
  vssrl.vi v24, v8, 3, v0.t
  vssra.vv v24, v16, v8
  vsmul.vv v24, v8, v16, v0.t
  vmul.vv v24, v8, v16
  vmulh.vx v24, v16, t1, v0.t
  vmulhu.vv v24, v8, v16
  vmulhsu.vx v24, v8, t1
  vmacc.vv v24, v8, v16, v0.t
  vnmsac.vx v24, t1, v16
  vdivu.vv v24, v8, v16
  vdiv.vx v24, v16, t1, v0.t
  vremu.vx v24, v8, t1
  vrem.vv v24, v8, v16
  vid.v   v24, v0.t
  vmand.mm v2, v3, v0
  vmnor.mm v2, v3, v0
  vmxor.mm v2, v0, v3
  vmandn.mm v2, v3, v0
  vmorn.mm v2, v0, v3
  vmv.s.x v24, t1
  .if (\sew < 64) && (\ll < 3)
  vwaddu.vv v24, v8, v16
  vwadd.vx v24, v8, t1, v0.t
  vwsubu.wv v24, v16, v8
  vwsub.wx v24, v16, t1, v0.t
  vwmul.vv v24, v8, v16
  vwmaccu.vx v24, t1, v8, v0.t
  vnsrl.wv v24, v16, v8
  vnsra.wi v24, v16, 3, v0.t
  vnclipu.wx v24, v16, t2
  vnclip.wv v24, v16, v8, v0.t
  .endif
  .if \sew >= 16
  vzext.vf2 v24, v8
  vsext.vf2 v24, v16, v0.t
  .endif
  .if (\sew >= 32) && (\ll >= -1)
  vzext.vf4 v24, v8, v0.t
  vsext.vf4 v24, v16
  .endif
  .if \sew == 64
  vzext.vf8 v24, v8
  vsext.vf8 v24, v16, v0.t
  .endif
.endm

// One configuration: vl (full = 0: 3/4 VLMAX - 1, at least 1; full = 1: VLMAX), vxrm, the
// scalar operand t1, then every operation.
.macro CFG sew, lmul, ll, tp, mp, full
  PIP_SET_VL \sew, \lmul, \tp, \mp, \full
  csrwi   vxrm, (pip_cfg & 3)
  .set pip_cfg, pip_cfg + 1
  PIP_RAND_NEXT
  li      t1, ((pip_rand << 33) ^ (pip_rand << 7) ^ pip_rand ^ 0x8000000000000000)
  OPS \sew, \ll
.endm


  .text
  .globl main
main:
  la      a1, operands
  vl8re8.v v8, (a1)
  csrr    t0, vlenb
  slli    t0, t0, 3
  add     a1, a1, t0
  vl8re8.v v16, (a1)
  add     a1, a1, t0
  vl1re8.v v0, (a1)
  csrr    t0, vlenb
  add     a1, a1, t0
  vl1re8.v v3, (a1)
  li      t2, 5
  .set pip_cfg, 0
  PIP_RAND_INIT(0x1a7)
  PIP_FOR_EACH_VTYPE CFG, tu, mu, 0
  PIP_FOR_EACH_VTYPE CFG, ta, ma, 0
  PIP_FOR_EACH_VTYPE CFG, tu, ma, 1

  // vl = 0 writes nothing
  vsetivli zero, 1, e32, m1, tu, mu
  vmv1r.v v4, v8
  li      t3, 0
  vsetvli t0, t3, e32, m1, tu, mu
  vadd.vv v4, v8, v16
  vmseq.vv v4, v8, v16
  vmv.s.x v4, t1
  csrr    t0, vlenb
  vsetvli zero, t0, e8, m1, tu, mu
  vmseq.vv v6, v4, v8
  vmnand.mm v6, v6, v6
  vcpop.m t0, v6
  beqz    t0, 1f
  FAIL(1)
1:
  PASS

  .data
  .align 6
// Random operands for v8..v15, v16..v23, v0 and v3 at the largest VLEN (512 bits)
operands:
  PIP_RAND_INIT(0x0be)
  .rept (8 + 8 + 1 + 1) * 64 / 4
  PIP_RAND_NEXT
  .word ((pip_rand << 1) ^ (pip_rand >> 13)) & 0xffffffff
  .endr
