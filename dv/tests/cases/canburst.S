  .equ CANWIN, 0x50000000

  .section .text.start
  .globl _start
_start:
  la    s0, buffer
  li    s1, CANWIN
  li    s3, 0
  li    t0, 0x0f1e2d3c4b5a6978

  # Wait before the first window access, because the window is opened over
  # APB after the halves have left reset.
  li    t6, 400
1:
  addi  t6, t6, -1
  bnez  t6, 1b

  # A write and a read of the window in each of 21 rounds. The testbench
  # gives each access its own burst, so the addresses here are placeholders.
loop:
  sd    t0, 0(s1)
  ld    a5, 0(s1)
  sd    t0, 0(s0)
  slli  t1, t0, 9
  xor   t0, t0, t1
  addi  t0, t0, 0x47
  addi  s3, s3, 1
  li    t6, 20
2:
  addi  t6, t6, -1
  bnez  t6, 2b
  addi  s0, s0, 8
  li    t4, 21
  bltu  s3, t4, loop

  # no window access after the last round
  la    s0, buffer
done:
  sd    t0, 0(s0)
  addi  t0, t0, 1
  j     done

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
