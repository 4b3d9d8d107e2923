  .equ PERIPH, 0x40000000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    s1, PERIPH
  li    t0, 0
  li    t1, 0x9e3779b97f4a7c15

loop:
  # one TCM store per pass
  addi  t0, t0, 1
  andi  t2, t0, 0x3f8
  add   t2, t2, s0
  sd    t0, 0(t2)

  # two posted peripheral writes
  andi  t6, t0, 0x1f0
  add   t6, t6, s1
  sd    t0, 0(t6)
  sd    t1, 8(t6)

  # register work, about 150 instructions
  .rept 50
  mul   t3, t0, t1
  xor   t4, t3, t0
  add   t5, t4, t3
  .endr
  j     loop

  .data
  .align 3
buffer:
  .space 1024

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
