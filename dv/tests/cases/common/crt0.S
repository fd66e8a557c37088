// Start-up code of the test programs (bare metal, machine mode).
// Enables the V and F/D state, clears .bss, calls main and ends the run with main's return
// value through the HTIF tohost register: tohost = (code << 1) | 1, so code 0 passes.
// Any trap ends the run with code 0x80 | mcause. pip_memcmp compares two buffers.
#include "pip_test.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  la      t0, pip_trap
  csrw    mtvec, t0
  li      t0, MSTATUS_VS_FS_INITIAL
  csrs    mstatus, t0
  csrwi   fcsr, 0
  csrwi   vcsr, 0
  la      sp, __stack_top
  la      t0, __bss_start
  la      t1, __bss_end
1:
  bgeu    t0, t1, 2f
  sd      zero, 0(t0)
  addi    t0, t0, 8
  j       1b
2:
  call    main

  .globl pip_exit
pip_exit:
  slli    a0, a0, 1
  ori     a0, a0, 1
  la      t0, tohost
  sd      a0, 0(t0)
3:
  j       3b

  .globl pip_fail_with_a1
pip_fail_with_a1:
  mv      a0, a1
  j       pip_exit

  .align 2
pip_trap:
  csrr    a0, mcause
  andi    a0, a0, 0x3f
  ori     a0, a0, 0x80
  j       pip_exit

// int pip_memcmp(a0 = buffer 1, a1 = buffer 2, a2 = bytes): 0 if equal, else 1 + index of
// the first differing byte.
  .text
  .globl pip_memcmp
pip_memcmp:
  li      t2, 0
4:
  beq     t2, a2, 5f
  add     t0, a0, t2
  lbu     t0, 0(t0)
  add     t1, a1, t2
  lbu     t1, 0(t1)
  addi    t2, t2, 1
  beq     t0, t1, 4b
  mv      a0, t2
  ret
5:
  li      a0, 0
  ret

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
