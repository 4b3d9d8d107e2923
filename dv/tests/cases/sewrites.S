  .equ PERIPH, 0x40000000
  .equ FIFO, 0x40008000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    s1, PERIPH
  li    s2, FIFO
  li    s3, 0
  li    t0, 0x3c5a0f1e2d4b6978

loop:
  # two tcm stores
  sd    t0, 0(s0)
  sd    s3, 8(s0)

  # two posted writes, then a side-effecting read on another page
  andi  t2, s3, 0x3f0
  add   t2, t2, s1
  sd    t0, 0(t2)
  sd    s3, 8(t2)
  ld    a0, 0(s2)

  slli  t1, t0, 9
  xor   t0, t0, t1
  addi  t0, t0, 0x2b
  addi  s3, s3, 16
  addi  s0, s0, 16
  la    t4, buffer_end
  bltu  s0, t4, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 4096
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
