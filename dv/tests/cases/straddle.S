  .option norelax
  .option norvc
  .text
  .globl main
main:
  li s1, 6
  li a0, 0

  # branch-free runs entered at several window offsets, where the 32-bit
  # instruction in each block's last parcel extends the block by one parcel
loop:
  j entry0
  .balign 32
entry0:
  .rept 3
  .fill 15, 2, 0x0505
  addi a1, a1, 1
  .endr
  j entry2
  .balign 32
  .half 0x0001
entry2:
  .rept 3
  .fill 15, 2, 0x0505
  addi a1, a1, 2
  .endr
  j entry6
  .balign 32
  .fill 3, 2, 0x0001
entry6:
  .rept 3
  .fill 15, 2, 0x0505
  addi a1, a1, 3
  .endr
  j entry30
  .balign 32
  .fill 15, 2, 0x0001
entry30:
  .rept 3
  .fill 15, 2, 0x0505
  addi a1, a1, 4
  .endr
  j page_run

  # a run into the end of a page, the last instruction of the page straddles it
  .balign 4096
  .fill 2020, 2, 0x0001
page_run:
  .rept 4
  .fill 3, 2, 0x0505
  addi a1, a1, 5
  .endr
  .fill 7, 2, 0x0505
  addi a2, a2, 1
  .rept 3
  .fill 15, 2, 0x0505
  addi a1, a1, 6
  .endr

  addi s1, s1, -1
  beqz s1, 1f
  j loop
1:
  ret
