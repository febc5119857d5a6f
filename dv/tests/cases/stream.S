  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # straight-line code larger than the i-cache, run three times
  li s1, 3
1:
  call stream_lo
  # a hot loop between the passes, long enough for a register sequence
  li t0, 300
3:
  addi t0, t0, -1
  bnez t0, 3b
  addi s1, s1, -1
  bnez s1, 1b

  # six lines of one set, more than its ways
  li s1, 40
2:
  call conflict0
  call conflict1
  call conflict2
  call conflict3
  call conflict4
  call conflict5
  addi s1, s1, -1
  bnez s1, 2b

  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 64
stream_lo:
  .rept 12000
  addi a0, a0, 100
  c.addi a1, 1
  c.addi a2, 2
  .endr
  ret
stream_hi:

  .balign 16384
conflict0:
  addi a3, a3, 1
  ret
  .balign 16384
conflict1:
  addi a3, a3, 2
  ret
  .balign 16384
conflict2:
  addi a3, a3, 3
  ret
  .balign 16384
conflict3:
  addi a3, a3, 4
  ret
  .balign 16384
conflict4:
  addi a3, a3, 5
  ret
  .balign 16384
conflict5:
  addi a3, a3, 6
  ret
