  .option norvc
  .text
  .globl main

  # q and r are random bits of a generator. The branch on r mispredicts half
  # the time, and each of its successors opens with a branch on q, which
  # repeats the branch on q two branches earlier. The perceptron learns it
  # from history while the L0 and the bimodal counter see random outcomes, so
  # the first block after a redirect is often overridden at S3, with its end
  # moved earlier or later.
main:
  li s1, 1200
  li s2, 0x1234567
  li s3, 1103515245
  li s4, 12345
  j s3_lo
  .balign 64
s3_lo:
  mul s2, s2, s3
  add s2, s2, s4
  srli t1, s2, 17
  andi t1, t1, 1
  srli t2, s2, 23
  andi t2, t2, 1
  beqz t1, 1f
  addi a0, a0, 1
1:
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  beqz t2, r_taken

  # fall-through successor, at the start of the next window
r_fall:
  beqz t1, fall_copy_taken
  addi a1, a1, 1
  addi a2, a2, 1
  j join
  .balign 32
fall_copy_taken:
  addi a3, a3, 1
  j join

  .balign 32
r_taken:
  beqz t1, taken_copy_taken
  addi a4, a4, 1
  addi a5, a5, 1
  j join
  .balign 32
taken_copy_taken:
  addi a6, a6, 1
  j join

  .balign 32
join:
  addi s1, s1, -1
  bnez s1, s3_lo
s3_hi:
  ret
