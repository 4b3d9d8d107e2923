  .section .text.start
  .globl _start
_start:
  li    t0, 0
  li    t1, 0x9e3779b97f4a7c15

loop:
  addi  t0, t0, 1
  mul   t2, t0, t1
  xor   t3, t2, t0
  srli  t4, t3, 7
  add   t5, t4, t2
  j     loop

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
