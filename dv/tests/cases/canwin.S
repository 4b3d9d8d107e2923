  .equ PERIPH, 0x40000000
  .equ CANWIN, 0x50000000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    s1, CANWIN
  li    s2, PERIPH
  li    s3, 0
  li    t0, 0x0f1e2d3c4b5a6978

  # Wait before the first window access, because the window is opened over
  # APB after the halves have left reset.
  li    t6, 400
1:
  addi  t6, t6, -1
  bnez  t6, 1b

loop:
  # tcm store
  sd    t0, 0(s0)

  # controller registers: full and narrow writes, then a read-back
  andi  t2, s3, 0x1f8
  add   t2, t2, s1
  sd    t0, 0(t2)
  sw    t0, 0x204(t2)
  sh    t0, 0x402(t2)
  ld    a4, 0(t2)
  lwu   a5, 0x204(t2)
  add   t0, t0, a4
  xor   t0, t0, a5

  # bus write between window writes
  andi  t3, s3, 0x78
  add   t3, t3, s2
  sd    t0, 0(t3)

  slli  t1, t0, 5
  add   t0, t0, t1
  addi  t0, t0, 0x35
  addi  s3, s3, 8
  addi  s0, s0, 8
  la    t4, buffer_end
  bltu  s0, t4, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 2048
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
