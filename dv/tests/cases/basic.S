  .equ PERIPH, 0x40000000
  .equ FIFO, 0x40008000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    s1, PERIPH
  li    s2, FIFO
  li    s3, 0
  li    t0, 0x0123456789abcdef

loop:
  # tcm traffic
  sd    t0, 0(s0)
  sw    t0, 12(s0)
  sh    t0, 22(s0)
  sb    t0, 31(s0)
  ld    a0, 0(s0)
  lw    a1, 12(s0)
  lhu   a2, 22(s0)
  lb    a3, 31(s0)
  add   t0, t0, a0
  xor   t0, t0, a1
  slli  t1, t0, 7
  add   t0, t0, t1
  addi  s0, s0, 32

  # peripheral write and read-back
  andi  t2, s3, 0x3f8
  add   t2, t2, s1
  sd    t0, 0(t2)
  sw    a1, 8(t2)
  ld    a4, 0(t2)
  add   t0, t0, a4

  # side-effecting pop every eighth pass
  andi  t3, s3, 7
  bnez  t3, 1f
  ld    a5, 0(s2)
1:
  addi  s3, s3, 1
  la    t4, buffer_end
  bltu  s0, t4, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 8192
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
