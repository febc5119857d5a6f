  .text
  .globl main
main:
  li s1, 4
  li a0, 0

  # each illegal encoding traps and the handler resumes after it
loop:
  addi a0, a0, 1
  .half 0x0000
  addi a0, a0, 2
  .word 0x0000000b
  c.addi a0, 1
  .word 0x7e000033
  .half 0x4002
  c.addi a0, 3
  .half 0x2001
  .word 0x00004073
  addi a0, a0, 4
  .half 0x9c61
  .word 0x06000053
  .word 0x0400705b
  c.li a1, 1
  .half 0x6001
  .half 0x8002
  addi s1, s1, -1
  bnez s1, loop
  ret
