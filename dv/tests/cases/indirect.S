  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 200
  li s2, 0x2545
  la s3, cases
  la s4, handlers

  # switch on a pseudo-random value through a jump table
loop:
  li t0, 1103515245
  mul s2, s2, t0
  li t2, 12345
  add s2, s2, t2
  srli t1, s2, 16
  andi t1, t1, 7
  slli t1, t1, 3
  add t1, t1, s3
  ld t1, 0(t1)
  jr t1

case0:
  addi a0, a0, 1
  j joined
case1:
  addi a0, a0, 2
  j joined
case2:
  c.addi a0, 3
  c.j joined
case3:
  xori a0, a0, 4
  j joined
case4:
  addi a0, a0, 5
case5:
  addi a0, a0, 6
  j joined
case6:
  slli a0, a0, 1
  j joined
case7:
  srli a0, a0, 1

joined:
  # indirect call through a function pointer
  srli t1, s2, 20
  andi t1, t1, 1
  slli t1, t1, 3
  add t1, t1, s4
  ld t1, 0(t1)
  jalr t1
  c.mv t2, t1
  c.jalr t2

  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

handler0:
  addi a1, a1, 1
  ret
handler1:
  addi a1, a1, -1
  ret

  .section .rodata
  .balign 8
cases:
  .dword case0, case1, case2, case3, case4, case5, case6, case7
handlers:
  .dword handler0, handler1
