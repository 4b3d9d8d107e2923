  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    t0, 1
  li    t1, 3

loop:
  sd    t0, 0(s0)
  add   t0, t0, t1
  sd    t1, 8(s0)
  xor   t1, t1, t0
  sd    t0, 16(s0)
  addi  s0, s0, 24
  add   t1, t1, t0
  la    t4, buffer_end
  bltu  s0, t4, loop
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
