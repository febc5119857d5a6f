  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 400
  li s2, 0x2545
  la s3, cases
  la s4, handlers

loop:
  li t0, 1103515245
  mul s2, s2, t0
  li t2, 12345
  add s2, s2, t2

  # conditional branch on a random bit
  srli t1, s2, 17
  andi t1, t1, 1
  beqz t1, 1f
  addi a0, a0, 1
1:
  # jump table
  srli t1, s2, 16
  andi t1, t1, 3
  slli t1, t1, 3
  add t1, t1, s3
  ld t1, 0(t1)
  jr t1

case0:
  addi a0, a0, 3
  j joined
case1:
  xori a0, a0, 5
  j joined
case2:
  slli a0, a0, 1
  j joined
case3:
  srli a0, a0, 1

joined:
  # indirect call through a function pointer
  srli t1, s2, 20
  andi t1, t1, 1
  slli t1, t1, 3
  add t1, t1, s4
  ld t1, 0(t1)
  jalr t1

  # recursion deeper than the return address stack every eighth pass
  andi t1, s1, 7
  bnez t1, 2f
  li a0, 36
  call descend
2:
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

descend:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  beqz a0, 1f
  call descend
1:
  ld a0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .section .rodata
  .balign 8
cases:
  .dword case0, case1, case2, case3
handlers:
  .dword handler0, handler1
