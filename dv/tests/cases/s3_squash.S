  .option norvc
  .text
  .globl main

  # The loop of s3_redirect.S, with the successors of both branches on q
  # placed in lines of one I-cache set far from the loop. Four calls to lines
  # of the same set evict them again in every pass, so a block that follows
  # the S2 direction of a branch on q into them misses, and an S3 override
  # squashes it while its lines are still cold.
main:
  mv s5, ra
  li s1, 600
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

  # each successor of the branch on r leaves its window at once either way
r_fall:
  beqz t1, cold_fall_taken
  addi a1, a1, 1
  j cold_fall_not_taken
  .balign 32
r_taken:
  beqz t1, cold_taken_taken
  addi a2, a2, 1
  j cold_taken_not_taken

  .balign 32
join:
  jal ra, evict0
  jal ra, evict1
  jal ra, evict2
  jal ra, evict3
  addi s1, s1, -1
  bnez s1, s3_lo
s3_hi:
  mv ra, s5
  ret

  # successors, 16 KiB apart, so all of them and the eviction lines share
  # one set of the 4-way cache
  .balign 0x10000
cold_fall_taken:
  addi a3, a3, 1
  j join
  .balign 0x4000
cold_fall_not_taken:
  addi a4, a4, 1
  j join
  .balign 0x4000
cold_taken_taken:
  addi a5, a5, 1
  j join
  .balign 0x4000
cold_taken_not_taken:
  addi a6, a6, 1
  j join

  .balign 0x4000
evict0:
  addi a7, a7, 1
  ret
  .balign 0x4000
evict1:
  addi a7, a7, 1
  ret
  .balign 0x4000
evict2:
  addi a7, a7, 1
  ret
  .balign 0x4000
evict3:
  addi a7, a7, 1
  ret
