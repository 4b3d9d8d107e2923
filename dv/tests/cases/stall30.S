  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  la    s1, buffer_end
  li    t0, 0x243f6a8885a308d3
  li    t1, 0x13198a2e03707344
  li    t3, 0

  # twenty instructions, six of them TCM stores, with loads and stores right
  # after stores to the same doubleword
loop:
  sd    t0, 0(s0)
  ld    a0, 0(s0)
  sw    t1, 4(s0)
  sb    t0, 1(s0)
  add   t0, t0, a0
  lw    a1, 4(s0)
  xor   t1, t1, a1
  sd    t1, 8(s0)
  sh    t0, 10(s0)
  slli  t2, t0, 3
  ld    a2, 8(s0)
  add   t0, t0, t2
  sd    t0, 16(s0)
  add   t1, t1, a2
  xor   t3, t3, t0
  srli  t5, t1, 7
  add   t3, t3, t5
  or    t6, t3, t1
  addi  s0, s0, 24
  bltu  s0, s1, loop
  la    s0, buffer
  j     loop

  .data
  .align 3
buffer:
  .space 49152
buffer_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
