  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 12

  # calls whose first instruction traps, reached by jal
loop:
  jal ra, ecall_first
  jal ra, illegal_first
  jal ra, ebreak_first
  call cebreak_first
  li a0, 1
  ecall
  addi a0, a0, 1
  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

ecall_first:
  ecall
  addi a1, a1, 1
  ret

illegal_first:
  .word 0x0000000b
  addi a1, a1, 2
  ret

ebreak_first:
  .option push
  .option norvc
  ebreak
  .option pop
  addi a1, a1, 3
  ret

  .balign 32
  .half 0x0001
cebreak_first:
  c.ebreak
  c.addi a1, 4
  c.jr ra
