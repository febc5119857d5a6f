  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 6

loop:
  # addi a0, x0, s1 for this iteration
  slli s2, s1, 20
  li t1, 0x00000513
  or s2, s2, t1

  # patch code that has just run and is hot in the cache
  call patch_site
  la t2, patch_site
  sw s2, 0(t2)
  fence.i
  call patch_site

  # patch the next line while its fill may still be in flight
  la t2, ahead_patch
  addi s3, s2, 0x100
  j ahead_hot

  # patch a line just jumped to, then fence at once
back:
  la t2, cold_patch
  addi s3, s2, 0x200
  j cold_line

  # address-space fences, back to back with different scopes
next:
  sfence.vma
  li a1, 5
  sfence.vma x0, a1
  la a2, patch_site
  sfence.vma a2, x0
  sfence.vma a2, a1
  addi s1, s1, -1
  bnez s1, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 4
patch_site:
  addi a0, x0, 0
  ret

  # the patched line is answered slowly, so its first fill is still in
  # flight when the fence is taken
  .balign 64
  .fill 13, 4, 0x00000013
ahead_hot:
  sw s3, 0(t2)
  fence.i
  j ahead_line
  .balign 64
slow_lo:
ahead_line:
  addi a1, x0, 1
  addi a1, a1, 1
ahead_patch:
  addi a0, x0, 0
  j back
  .balign 64
slow_hi:

  .balign 64
cold_line:
  sw s3, 0(t2)
  fence.i
  addi a1, x0, 2
cold_patch:
  addi a0, x0, 0
  j next
