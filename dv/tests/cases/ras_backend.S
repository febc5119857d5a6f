  .text
round:
  addi sp, sp, -16
  sd ra, 8(sp)
  mul s2, s2, s3
  add s2, s2, s4

  # random branch just before a call
  srli t1, s2, 33
  andi t1, t1, 1
  beqz t1, 1f
  jal ra, leaf_a
1:
  call middle

  # indirect call with a random target, its mispredicts redirect from a call
  srli t1, s2, 41
  andi t1, t1, 8
  add t2, s5, t1
  ld t2, 0(t2)
  jalr t2
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

middle:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, leaf_b

  # random branch just before a return
  srli t1, s2, 37
  andi t1, t1, 1
  bnez t1, 2f
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
2:
  addi a0, a0, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

leaf_a:
  addi a1, a1, 1
  ret

leaf_b:
  addi a2, a2, 1
  ret

leaf_c:
  addi a3, a3, 1
  ret

leaf_d:
  xori a3, a3, 5
  ret

  # main comes last and leaves through finish, so no wrong path falls through its
  # end into a function and pushes there after popping two frames
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s2, 0x1d872b41
  li s3, 6364136223846793005
  li s4, 1442695040888963407
  la s5, leaves
  li s1, 20
warm_loop:
  call round
  addi s1, s1, -1
  bnez s1, warm_loop

  .globl ras_warm
ras_warm:
  li s1, 300
measure_loop:
  call round
  addi s1, s1, -1
  bnez s1, measure_loop
  j finish

  .section .rodata
  .balign 8
leaves:
  .dword leaf_c
  .dword leaf_d
