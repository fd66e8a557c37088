// fp_arith: directed floating-point instructions of "RISC-V "V" Vector Extension 1.0", sections 13,
// 14.3 and 14.4: add, subtract, multiply, divide, square root, all fused multiply-adds, min/max,
// sign injection, compares, classify, merge and move, conversions (including rtz and rod),
// vfrec7/vfrsqrt7, FP slide1, ordered reductions, and at SEW 32 the widening and narrowing forms.
// SEW 32 (LMUL 1/2..8) and 64 (LMUL 1..8) with the three policy settings of int_arith; frm steps
// through rne, rtz, rdn, rup, rmm. Operands are random bit patterns (NaNs, infinities and
// subnormals included), so fflags are exercised. vfredusum and vfwredusum, whose order of additions
// is the implementation's, run on small integers only, where every order gives the same sum. The
// results are checked through the trace against Spike.
#include "pip_test.h"

.macro FCFG sew, lmul, ll, tp, mp, full
  .if \sew >= 32
  PIP_SET_VL \sew, \lmul, \tp, \mp, \full
  csrwi   frm, (pip_cfg % 5)
  .set pip_cfg, pip_cfg + 1
  .if \sew == 32
  flw     fa0, (pip_cfg * 8) % 256(a2)
  .else
  fld     fa0, (pip_cfg * 8) % 256(a2)
  .endif
  vfadd.vv v24, v8, v16
  vfadd.vf v24, v8, fa0, v0.t
  vfsub.vv v24, v8, v16, v0.t
  vfrsub.vf v24, v16, fa0
  vfmul.vv v24, v8, v16
  vfmul.vf v24, v16, fa0, v0.t
  vfdiv.vv v24, v8, v16, v0.t
  vfrdiv.vf v24, v8, fa0
  vfsqrt.v v24, v16
  vfmacc.vv v24, v8, v16
  vfnmacc.vf v24, fa0, v16, v0.t
  vfmsac.vv v24, v8, v16, v0.t
  vfnmsac.vf v24, fa0, v8
  vfmadd.vv v24, v8, v16
  vfnmadd.vf v24, fa0, v16, v0.t
  vfmsub.vv v24, v16, v8
  vfnmsub.vf v24, fa0, v8, v0.t
  vfmin.vv v24, v8, v16
  vfmax.vf v24, v8, fa0, v0.t
  vfsgnj.vv v24, v8, v16
  vfsgnjn.vf v24, v16, fa0, v0.t
  vfsgnjx.vv v24, v8, v16
  vmfeq.vv v2, v8, v16
  vmfne.vf v2, v8, fa0, v0.t
  vmflt.vv v2, v8, v16, v0.t
  vmfle.vf v2, v16, fa0
  vmfgt.vf v2, v8, fa0
  vmfge.vf v2, v16, fa0, v0.t
  vfclass.v v24, v8
  vfmerge.vfm v24, v16, fa0, v0
  vfmv.v.f v24, fa0
  vfmv.s.f v24, fa0
  vfmv.f.s fa1, v8
  vfcvt.xu.f.v v24, v8
  vfcvt.x.f.v v24, v16, v0.t
  vfcvt.rtz.xu.f.v v24, v16
  vfcvt.rtz.x.f.v v24, v8, v0.t
  vfcvt.f.xu.v v24, v8
  vfcvt.f.x.v v24, v16, v0.t
  vfrec7.v v24, v8
  vfrsqrt7.v v24, v16, v0.t
  vfslide1up.vf v24, v8, fa0
  vfslide1down.vf v24, v16, fa0, v0.t
  vfredosum.vs v24, v8, v16
  vfredmin.vs v24, v8, v16, v0.t
  vfredmax.vs v24, v16, v8
  // unordered sum of small integers float(v8 & 0x3ff) from 0: exact in any order
  li      t1, 0x3ff
  vand.vx v24, v8, t1
  vfcvt.f.xu.v v24, v24
  vfredusum.vs v4, v24, v5
  .if (\sew == 32) && (\ll < 3)
  vfwadd.vv v24, v8, v16
  vfwadd.wf v24, v16, fa0, v0.t
  vfwsub.vf v24, v8, fa0
  vfwsub.wv v24, v16, v8, v0.t
  vfwmul.vv v24, v8, v16, v0.t
  vfwmacc.vf v24, fa0, v8
  vfwnmsac.vv v24, v8, v16, v0.t
  vfwcvt.f.f.v v24, v8
  vfwcvt.f.x.v v24, v16, v0.t
  vfwcvt.xu.f.v v24, v8
  vfwcvt.rtz.x.f.v v24, v16
  vfncvt.f.f.w v24, v16
  vfncvt.rod.f.f.w v24, v16, v0.t
  vfncvt.x.f.w v24, v16
  vfncvt.rtz.xu.f.w v24, v16, v0.t
  vfncvt.f.xu.w v24, v16
  vfwredosum.vs v24, v8, v16
  vand.vx v24, v8, t1
  vfcvt.f.xu.v v24, v24
  vfwredusum.vs v4, v24, v5, v0.t
  .endif
  .endif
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
  vsetvli t0, zero, e64, m1, ta, ma
  vmv.v.i v5, 0                   // zero start value of the unordered reductions
  la      a2, scalars
  .set pip_cfg, 0
  PIP_FOR_EACH_VTYPE FCFG, tu, mu, 0
  PIP_FOR_EACH_VTYPE FCFG, ta, ma, 0
  PIP_FOR_EACH_VTYPE FCFG, tu, ma, 1
  PASS

  .data
  .align 6
// Random bit patterns for v8..v15, v16..v23 and v0 at the largest VLEN (512 bits)
operands:
  PIP_RAND_INIT(0xf9a)
  .rept (8 + 8 + 1) * 64 / 4
  PIP_RAND_NEXT
  .word ((pip_rand << 1) ^ (pip_rand >> 15)) & 0xffffffff
  .endr
// Scalar operands: random signs and mantissas with moderate exponents
scalars:
  .rept 32
  PIP_RAND_NEXT
  .word PIP_RAND_F32(4, 0x70, 0, 0x1f, 8)
  PIP_RAND_NEXT
  .word (((pip_rand >> 4) & 1) << 31) | ((0x3f0 + (pip_rand & 0x1f)) << 20) | \
        ((pip_rand >> 8) & 0xfffff)
  .endr
