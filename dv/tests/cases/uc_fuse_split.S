  .option norvc
  .text
  .globl main

  # The window at split_window holds a fusable LUI and ADDI at its start.
  # Entered there, its line holds them as one micro-op. Entered 28 bytes
  # earlier, a branch-free block of 32 bytes ends after the LUI, inside that
  # micro-op, so the line must not serve it.
main:
  li s1, 200
loop:
  la s5, 1f
  j split_window
1:
  la s5, 2f
  j split_entry
2:
  addi s1, s1, -1
  bnez s1, loop
  ret

  .balign 32
  nop
split_entry:
  .rept 7
  addi a1, a1, 1
  .endr
split_window:
  lui a0, 0x12345
  addi a0, a0, 0x678
  jr s5
