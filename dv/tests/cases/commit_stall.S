  .option norelax
  .option norvc
  .text
  .globl main
main:
  li s1, 240
  li s2, 0x1234567
  li s3, 1103515245
  li s4, 12345

  # a loop of 40 blocks: the head, 38 jumps over a nop, and a random branch
  .balign 64
stall_lo:
  mul s2, s2, s3
  add s2, s2, s4
  srli t1, s2, 17
  andi t1, t1, 1
  j 1f
  .balign 16
1:
  .rept 38
  addi a0, a0, 1
  addi a1, a1, 1
  j 1f
  nop
1:
  .endr
  beqz t1, lat_taken
lat_lo:
  addi a2, a2, 1
lat_taken:
  addi s1, s1, -1
  bnez s1, stall_lo
lat_hi:
  ret
