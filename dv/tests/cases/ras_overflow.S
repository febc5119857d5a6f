  .text
  # recursion past the 32 entries, then calls that fit
pass:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 40
  call rec_a
  call shallow
  li a0, 35
  call rec_b
  call shallow
  li a0, 20
  call rec_c
  call shallow
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # Three functions call each other in turn, so consecutive return addresses differ and
  # a slot overwritten 32 calls later holds another address.
rec_a:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 1f
  jal ra, rec_b
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

rec_b:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 1f
  la a5, rec_c
  c.jalr a5
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  .option push
  .option norvc
  jalr zero, 0(ra)
  .option pop

rec_c:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 1f
  .option push
  .option norelax
  call rec_a
  .option pop
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

shallow:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, leaf
  call middle
  jal t0, leaf_t0
  jal ra, leaf
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

middle:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, leaf
  jal t0, leaf_t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

leaf:
  addi a1, a1, 1
  ret

leaf_t0:
  addi a2, a2, 1
  jr t0

  # main comes last and leaves through finish, so no wrong path falls through its
  # end into a function and pushes there after popping two frames
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 3
warm_loop:
  call pass
  addi s1, s1, -1
  bnez s1, warm_loop

  .globl ras_warm
ras_warm:
  li s1, 6
measure_loop:
  call pass
  addi s1, s1, -1
  bnez s1, measure_loop
  j finish
