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

  # 4 MiB above main, so no l1 slot can hold a target between the two regions, and calls
  # between them need auipc and jalr. The section starts 32 bytes below 0x8040_0000 with code
  # that is reached across that boundary, so the assembler sees the branches and keeps them
  # short
  .section .far, "ax"
edge_call:
  addi sp, sp, -16
  sd ra, 8(sp)
  .option push
  .option norvc
  .globl far_site_0
far_site_0:
  jal ra, far_leaf
  .option pop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

edge_hop:
  addi a0, a0, 1
  .option push
  .option norvc
  .globl far_site_4
far_site_4:
  bgez s1, edge_hop_back
  .option pop

  .org 0x20
far_round:
  addi sp, sp, -16
  sd ra, 8(sp)
  call near_leaf_a
  call far_mid
  call near_leaf_b
  call edge_call

  # a call, a jump and a branch down into the next region below, each coming back up.
  # s1 counts rounds down to 1, so the branches on it are always taken
  .option push
  .option norvc
  .globl far_site_1
far_site_1:
  jal ra, low_leaf
  .globl far_site_2
far_site_2:
  j low_hop
low_hop_back:
  .globl far_site_3
far_site_3:
  bgez s1, edge_hop
edge_hop_back:
  .option pop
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

  # 4 KiB below 0x8040_0000, in reach of a jal from the far code
  .section .far_low, "ax"
low_leaf:
  addi a0, a0, 11
  ret

low_hop:
  xori a0, a0, 13
  .option push
  .option norvc
  .globl far_site_5
far_site_5:
  j low_hop_back
  .option pop

  .section .rodata
  .balign 8
cases:
  .dword case0, case1, case2, case3, case4, case5, case6, case7
next_case:
  .byte 5, 6, 7, 4, 0, 2, 3, 1
