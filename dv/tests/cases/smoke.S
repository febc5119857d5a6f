  .text
  .globl main
main:
  li a0, 0
  li a1, 60
  la s0, buffer

  # counted loop with a data-dependent branch
loop:
  addi a0, a0, 3
  xor a2, a0, a1
  slli a3, a2, 2
  add a4, a3, a0
  andi a5, a4, 0xff
  sd a4, 0(s0)
  ld a6, 0(s0)
  sw a5, 8(s0)
  lw a7, 8(s0)
  andi t0, a0, 4
  beqz t0, skip
  sub a4, a4, a5
  sh a4, 12(s0)
skip:
  addi a1, a1, -1
  bnez a1, loop
  ret

  .data
  .balign 8
buffer:
  .dword 0, 0, 0, 0
