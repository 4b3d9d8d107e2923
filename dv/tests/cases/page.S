  .equ PERIPH, 0x40000000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    a0, 0x40001000
  li    a1, 0x40002000
  li    a2, 0x40003000
  li    a3, 0x40004000
  li    a4, 0x40005000
  li    s3, 0
  li    s4, 0
  li    t0, 0x3c5a0f1e2d4b6978

  # Wait before the first write, because the mode is set over APB after the
  # halves have left reset.
  li    t6, 400
1:
  addi  t6, t6, -1
  bnez  t6, 1b

loop:
  # five writes, each to a page of its own
  andi  t2, s3, 0x1f8
  add   t3, t2, a0
  sd    t0, 0(t3)
  add   t3, t2, a1
  sd    t0, 0(t3)
  add   t3, t2, a2
  sd    t0, 0(t3)
  add   t3, t2, a3
  sd    t0, 0(t3)
  add   t3, t2, a4
  sd    t0, 0(t3)

  # a read of the page of the first, third or fifth write
  slli  t4, s4, 13
  add   t4, t4, a0
  add   t4, t4, t2
  ld    a5, 0(t4)

  # the loaded value is not used, so the stores stay as the log gives them
  sd    t0, 0(s0)
  slli  t1, t0, 7
  xor   t0, t0, t1
  addi  t0, t0, 0x2b
  addi  s3, s3, 8
  addi  s4, s4, 1
  li    t5, 3
  bne   s4, t5, 2f
  li    s4, 0
2:
  # a pause between rounds, so that the writes of one round drain first
  li    t6, 300
3:
  addi  t6, t6, -1
  bnez  t6, 3b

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
