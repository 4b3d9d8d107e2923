  .equ DATA, 0x50000000

  .section .text.start
  .globl _start
_start:
  li    s0, DATA
  # long enough for the mode change
  li    t0, 4000
1:
  addi  t0, t0, -1
  bnez  t0, 1b

  # read A, the core waits for its answer
  ld    a0, 0x10(s0)

  # long enough for a rollback and the change of mode before read B
  li    t0, 1500
2:
  addi  t0, t0, -1
  bnez  t0, 2b

  ld    a1, 0x18(s0)

  li    t0, 200
3:
  addi  t0, t0, -1
  bnez  t0, 3b
4:
  j     4b

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .globl fromhost
fromhost: .dword 0
