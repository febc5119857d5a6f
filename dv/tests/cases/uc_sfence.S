  .option norvc
  .text
  .globl main

  # Hot code runs from the micro-op cache, then two SFENCE.VMA of different
  # scope follow each other within one sweep, and the hot code runs again.
  .macro hot_call
  call hot_lo
  call hot_lo
  .endm

main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 16
  li a1, 5
  li a2, 0

loop:
  hot_call
  sfence.vma x0, a1
  sfence.vma
  hot_call
  sfence.vma
  sfence.vma x0, a1
  hot_call
  sfence.vma x0, a2
  sfence.vma x0, a1
  hot_call
  sfence.vma x0, a2
  sfence.vma x0, a2
  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # several windows in several sets, each a micro-op cache line
  .balign 64
hot_lo:
  li t0, 6
1:
  .rept 20
  addi a3, a3, 1
  .endr
  addi t0, t0, -1
  bnez t0, 1b
  ret
