  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 3000
  li s4, 0
  la s3, cases
  la s5, next_case

  # the next case follows from the current one, so the path through the previous
  # case's jump back predicts the target
dispatch:
  addi s1, s1, -1
  beqz s1, done
  add t0, s5, s4
  lbu s4, 0(t0)
  slli t1, s4, 3
  add t1, t1, s3
  ld t1, 0(t1)
  .globl ind_site
ind_site:
  jr t1

case0:
  addi a0, a0, 1
  j dispatch
case1:
  addi a0, a0, 2
  j dispatch
case2:
  c.addi a0, 3
  c.j dispatch
case3:
  xori a0, a0, 4
  j dispatch
case4:
  addi a0, a0, 5
  j dispatch
case5:
  slli a0, a0, 1
  j dispatch
case6:
  srli a0, a0, 1
  c.j dispatch
case7:
  addi a0, a0, 7
  j dispatch

done:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .section .rodata
  .balign 8
cases:
  .dword case0, case1, case2, case3, case4, case5, case6, case7
next_case:
  .byte 5, 6, 7, 4, 0, 2, 3, 1
