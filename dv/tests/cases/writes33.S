  .equ PERIPH, 0x40000000

  .section .text.start
  .globl _start
_start:
  li    s1, PERIPH
  li    t0, 0x1000

loop:
  .set offset, 0
  .rept 40
  sd    t0, offset(s1)
  .set offset, offset + 8
  .endr
  addi  t0, t0, 1
  addi  t1, t0, 3
  xor   t2, t1, t0
  j     loop

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
