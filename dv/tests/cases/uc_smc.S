  .option norvc
  .text
  .globl main

main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 8

loop:
  # addi a0, x0, s1 for this iteration
  slli s2, s1, 20
  li t1, 0x00000513
  or s2, s2, t1

  # The store and the fence open a block of 13 instructions that ends with
  # the patched one. Decode takes three groups, so the block's line is still
  # being built when the fence is taken.
  la t2, near_patch
  j near_window
near_back:

  # The fence sits in another window, and fetch runs ahead into the patched
  # window, which has just run twice and is held by the micro-op cache.
  la t2, far_patch
  addi s3, s2, 0x100
  la s5, 1f
  j far_window
1:
  la s5, 2f
  j far_window
2:
  la s5, far_back
  j far_fence
far_back:

  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 32
near_window:
  sw s2, 0(t2)
  fence.i
  .option push
  .option rvc
  .rept 10
  c.addi a1, 1
  .endr
  .option pop
near_patch:
  addi a0, x0, 0
  j near_back

  .balign 64
far_fence:
  sw s3, 0(t2)
  fence.i
  j far_window
  .balign 32
far_window:
  addi a2, a2, 1
far_patch:
  addi a0, x0, 0
  addi a3, a3, 1
  jr s5
