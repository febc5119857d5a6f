  .option norvc
  .text
  .globl main

  # A branch on a random bit in a hot loop. Both of its successors start a
  # block that ends early at a taken jump, so without an L0 entry the L1 BTB
  # corrects the first block after each redirect at S2.
main:
  li s1, 1200
  li s2, 0x1234567
  li s3, 1103515245
  li s4, 12345
  j lat_lo
  .balign 64
lat_lo:
  mul s2, s2, s3
  add s2, s2, s4
  srli t1, s2, 17
  andi t1, t1, 1
  beqz t1, taken_path
  addi a0, a0, 1
  j join
  .balign 16
taken_path:
  addi a1, a1, 1
  j join
  .balign 16
join:
  addi s1, s1, -1
  bnez s1, lat_lo
lat_hi:
  ret
