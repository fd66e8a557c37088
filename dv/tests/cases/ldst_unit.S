// ldst_unit: directed unit-stride, mask and whole-register loads and stores of "RISC-V "V"
// Vector Extension 1.0", sections 7.4, 7.9. At every legal SEW and LMUL, with three policy
// and vl settings (tu/mu with a tail, ta/ma with a tail, tu/ma at VLMAX): vle/vse with
// EEW = SEW unmasked, masked (random v0) and with vstart > 0, EEW 8 and EEW 64 at other EMUL,
// and accesses that cross a 4 KiB page. Then vlm/vsm at several vl and whole-register loads
// and stores (1, 2, 4, 8 registers, EEW 8..64) with and without vstart.
// The results are checked through the trace (registers and the final memory image) against
// Spike; the program itself checks one store-load round trip (exit code 1).
#include "pip_test.h"

// a1: source (advances), s1: source page that a2 straddles, a3: store area (advances)
.macro UCFG sew, lmul, ll, tp, mp, full
  PIP_SET_VL \sew, \lmul, \tp, \mp, \full
  // a2 = s1 + 4096 - (half the access, rounded down to 8 bytes): crosses the page
  li      t4, \sew / 8
  mul     t4, t4, t0
  srli    t4, t4, 1
  andi    t4, t4, -8
  li      t5, 4096
  add     a2, s1, t5
  sub     a2, a2, t4
  csrr    t5, vlenb
  slli    t5, t5, 3            // bytes of 8 registers
  add     a4, a3, t5
  add     a5, a4, t5
  vle\sew\().v v8, (a1)
  vle\sew\().v v16, (a2), v0.t
  PIP_VSTART 2
  vle\sew\().v v24, (a1)
  PIP_VSTART 1
  vle\sew\().v v24, (a2), v0.t
  vse\sew\().v v8, (a3)
  vse\sew\().v v16, (a4), v0.t
  PIP_VSTART 1
  vse\sew\().v v24, (a5)
  PIP_VSTART 2
  vse\sew\().v v8, (a2), v0.t
  vle8.v  v8, (a2)
  vse8.v  v8, (a5), v0.t
  // EEW 64: EMUL = (64 / SEW) LMUL <= 8
  .if ((\sew == 8) && (\ll <= 0)) || ((\sew == 16) && (\ll <= 1)) || \
      ((\sew == 32) && (\ll <= 2)) || (\sew == 64)
  vle64.v v16, (a1), v0.t
  vse64.v v16, (a4)
  .endif
  addi    a1, a1, 72
  add     a3, a5, t5
  addi    a3, a3, 24
.endm

  .text
  .globl main
main:
  la      a1, src
  csrr    t0, vlenb
  add     a1, a1, t0
  vl1re8.v v0, (a1)            // random mask
  la      a1, src
  addi    a1, a1, 8
  la      s1, src
  li      t0, 4096
  add     s1, s1, t0
  la      a3, dst
  addi    a3, a3, 8
  PIP_FOR_EACH_VTYPE UCFG, tu, mu, 0
  PIP_FOR_EACH_VTYPE UCFG, ta, ma, 0
  PIP_FOR_EACH_VTYPE UCFG, tu, ma, 1

  // mask loads and stores: vl = 1, 13, 64, VLMAX at e8, m8 (evl = ceil(vl / 8))
  .irp avl, 1, 13, 64, 4096
  li      t1, \avl
  vsetvli t0, t1, e8, m8, ta, ma
  vlm.v   v2, (a2)
  vsm.v   v2, (a3)
  addi    a2, a2, 5
  addi    a3, a3, 67
  .endr
  vsetivli zero, 9, e16, mf2, tu, mu
  csrwi   vstart, 1
  vlm.v   v5, (a1)
  csrwi   vstart, 1
  vsm.v   v5, (a3)

  // whole-register loads and stores (vl and vtype do not matter)
  la      a1, src
  addi    a1, a1, 16
  la      a2, src
  li      t0, 4096 - 40
  add     a2, a2, t0
  addi    a3, a3, 61
  andi    a3, a3, -8
  vl1re8.v v4, (a1)
  vl2re16.v v6, (a2)
  vl4re32.v v12, (a1)
  vl8re64.v v24, (a2)
  vl1re64.v v9, (a2)
  vl2re8.v v10, (a1)
  vl4re16.v v20, (a2)
  vl8re32.v v16, (a1)
  csrwi   vstart, 5
  vl4re8.v v12, (a2)
  csrwi   vstart, 3
  vl2re64.v v6, (a1)
  csrr    t1, vlenb
  vs1r.v  v4, (a3)
  add     a3, a3, t1
  vs2r.v  v6, (a3)
  add     a3, a3, t1
  add     a3, a3, t1
  vs4r.v  v12, (a3)
  slli    t2, t1, 2
  add     a3, a3, t2
  vs8r.v  v24, (a3)
  slli    t2, t1, 3
  add     a3, a3, t2
  csrwi   vstart, 7
  vs2r.v  v10, (a3)
  // round trip: the last vs2r.v stored v11 whole at a3 + vlenb; load it back and compare
  add     a4, a3, t1
  vsetvli t0, t1, e8, m1, ta, ma
  vle8.v  v1, (a4)
  vmsne.vv v2, v1, v11
  vcpop.m t2, v2
  beqz    t2, 1f
  FAIL(1)
1:
  PASS

  .data
  .align 12
src:
  PIP_RAND_INIT(0x5a5)
  .rept 4096
  PIP_RAND_NEXT
  .word ((pip_rand << 3) ^ (pip_rand >> 11)) & 0xffffffff
  .endr
  .section .noinit, "aw", @nobits
  .align 12
dst:
  .space 0x30000
