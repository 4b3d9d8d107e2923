  .equ READS, 0x40001000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    s1, READS
  li    s3, 0
  li    t0, 0x0d15ea5e0b0e0000

  # a distinct value in each doubleword that the loop reads
  li    t1, 0x1111000000000001
  li    t2, 0x0101010101010101
  li    t3, 8
1:
  sd    t1, 0(s1)
  add   t1, t1, t2
  addi  s1, s1, 8
  addi  t3, t3, -1
  bnez  t3, 1b
  li    s1, READS

loop:
  # tcm stores for the undo log
  sd    t0, 0(s0)
  sd    s3, 8(s0)

  # four loads back to back, with no dependence between them
  andi  t2, s3, 0x20
  add   t2, t2, s1
  ld    a0, 0(t2)
  ld    a1, 8(t2)
  ld    a2, 16(t2)
  ld    a3, 24(t2)
  add   t0, t0, a0
  xor   t0, t0, a1
  add   t0, t0, a2
  xor   t0, t0, a3
  sd    t0, 16(s0)

  addi  s3, s3, 0x20
  addi  s0, s0, 24
  la    t4, buffer_end
  bltu  s0, t4, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 6144
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
