// ldst_fof: fault-only-first loads of "RISC-V "V" Vector Extension 1.0", section 7.7, against
// the end of memory (0x80100000: accesses at or past it raise access faults). The last 256
// bytes of memory are first filled by scalar stores. Cases: a load that stays in memory (vl
// kept), loads whose element k > 0 is the first past the end (vl trimmed to k) at EEW 8, 16,
// 32, 64, masked and unmasked, and a load whose elements past the end are all masked off.
// Exit code 1..6: vl after a case differs from the expected value.
#include "pip_test.h"

#define MEM_END 0x80100000

.macro FOF case, eew, lmul, avl, back, expect, mask
  li      t1, \avl
  vsetvli t0, t1, e\eew, \lmul, ta, mu
  li      a1, MEM_END - \back
  .ifc \mask, m
  vle\eew\()ff.v v8, (a1), v0.t
  .else
  vle\eew\()ff.v v8, (a1)
  .endif
  csrr    t2, vl
  li      t3, \expect
  beq     t2, t3, .Lok\@
  FAIL(\case)
.Lok\@:
.endm

  .text
  .globl main
main:
  li      a1, MEM_END - 256
  li      t0, 0x0123456789abcdef
  li      t1, 0x9e3779b97f4a7c15
  li      t2, 32
1:
  sd      t0, 0(a1)
  add     t0, t0, t1
  addi    a1, a1, 8
  addi    t2, t2, -1
  bnez    t2, 1b
  // v0 = 0b...11110111: element 3 inactive, the others active
  vsetivli zero, 1, e8, m1, ta, ma
  li      t0, 0xf7
  vmv.s.x v0, t0
  FOF 1, 32, m4, 16, 256, 16, u
  FOF 2, 32, m4, 16, 24, 6, u
  FOF 3, 8, m1, 16, 5, 5, m
  FOF 4, 16, m2, 16, 22, 11, u
  FOF 5, 64, m8, 16, 40, 5, m
  // elements 3.. past the end, element 3 masked off and 4.. are past vl = 4: no trim
  FOF 6, 64, m4, 4, 24, 4, m
  PASS
