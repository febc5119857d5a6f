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
  bne a0, s1, smc_failed

  # The fence sits in another window, and fetch runs ahead into the patched
  # window, which has just run twice and may be held by the micro-op cache.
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
  bne a2, s1, smc_failed

  # The hot function gets addi a6, x0, s1 and runs often enough after the
  # fence to be built and then served by the micro-op cache. Each call is
  # checked, so a stale micro-op changes the path as well as the trace.
  la t2, hot_patch
  addi s3, s2, 0x300
  sw s3, 0(t2)
  fence.i
  li s4, 24
3:
  jal ra, hot_function
  bne a6, s1, smc_failed
  addi s4, s4, -1
  bnez s4, 3b

  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # a wrong result ends the run with a failure code, so no trace is produced
smc_failed:
  li t0, 3
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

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

  .balign 64
hot_function:
  addi a4, a4, 1
hot_patch:
  addi a6, x0, 0
  addi a5, a5, 1
  ret
