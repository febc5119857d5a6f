  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s3, 0
  la s4, cases
  la s5, next_case
  la s6, dispatch
  li s1, 40
warm_loop:
  call far_round
  addi s1, s1, -1
  bnez s1, warm_loop

  .globl ras_warm
ras_warm:
  li s1, 300
measure_loop:
  call far_round
  addi s1, s1, -1
  bnez s1, measure_loop
  j finish

near_leaf_a:
  addi a0, a0, 3
  ret

near_leaf_b:
  xori a0, a0, 5
  ret

  # each case jumps back from its own address, so the path identifies the next case
case0:
  addi a0, a0, 1
  jr s6
case1:
  addi a0, a0, 2
  jr s6
case2:
  c.addi a0, 3
  c.jr s6
case3:
  xori a0, a0, 4
  jr s6
case4:
  addi a0, a0, 5
  jr s6
case5:
  slli a0, a0, 1
  jr s6
case6:
  srli a0, a0, 1
  c.jr s6
case7:
  addi a0, a0, 7
  jr s6

  # 2 MiB above main, so no l1 slot can hold a target between the two regions, and
  # calls between them need auipc and jalr
  .section .far, "ax"
far_round:
  addi sp, sp, -16
  sd ra, 8(sp)
  call near_leaf_a
  call far_mid
  call near_leaf_b
  call edge_call
  li s7, 8

  # eight jumps per round over a cycle of eight cases, so every round starts at the same case
dispatch:
  addi s7, s7, -1
  bltz s7, dispatch_done
  add t0, s5, s3
  lbu s3, 0(t0)
  slli t1, s3, 3
  add t1, t1, s4
  ld t1, 0(t1)
  .globl ind_site
ind_site:
  jr t1

dispatch_done:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

far_mid:
  addi sp, sp, -16
  sd ra, 8(sp)
  call near_leaf_a
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

far_leaf:
  addi a0, a0, 9
  ret

  # just below 0x8020_0000, so a jal reaches across the boundary
  .section .far_edge, "ax"
edge_call:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, far_leaf
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .section .rodata
  .balign 8
cases:
  .dword case0, case1, case2, case3, case4, case5, case6, case7
next_case:
  .byte 5, 6, 7, 4, 0, 2, 3, 1
