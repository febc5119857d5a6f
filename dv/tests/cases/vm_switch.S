# Translation mode and address space switches without a full fence. VA
# 0x80038000 holds code A untranslated and under Sv48, and code B under Sv39.
# VA 0x40000000 holds code C in address space 1 and code D in address space 2.
# Address space 2 runs a loop in that page until the micro-op cache holds it,
# address space 1 is then remapped to code E and fenced alone, and the loop
# of address space 2 runs again. The rest of 0x80000000 to 0x8003ffff is
# mapped to itself by global 4 KiB pages.

  .option norelax
  .equ PTE_BRANCH, 0x01
  .equ PTE_GIGA, 0xef
  .equ PTE_GLOBAL, 0xef
  .equ PTE_CODE, 0x4b
  .equ SATP_SV39_AS1, (8 << 60) | (1 << 44) | 0x80030
  .equ SATP_SV39_AS2, (8 << 60) | (2 << 44) | 0x80035
  .equ SATP_SV48_AS1, (9 << 60) | (1 << 44) | 0x8003c
  # The loop of address space 2 ends its window, so that none of its lines
  # runs on past the return.
  .equ HOT_OFFSET, 0x754

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li t0, (0x80000000 >> 2) | 0x1ffff
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  li a7, 1
  la a6, s_entry
  ecall

s_entry:
  li s1, 3
1:
  csrw satp, zero
  li t0, 0x80038000
  jalr ra, 0(t0)
  li t0, SATP_SV39_AS1
  csrw satp, t0
  li t0, 0x80038000
  jalr ra, 0(t0)
  li t0, SATP_SV48_AS1
  csrw satp, t0
  li t0, 0x80038000
  jalr ra, 0(t0)
  li t0, SATP_SV39_AS1
  csrw satp, t0
  li t0, 0x80038000
  jalr ra, 0(t0)
  addi s1, s1, -1
  bnez s1, 1b

  li s1, 3
2:
  li t0, SATP_SV39_AS1
  csrw satp, t0
  li t0, 0x40000000
  jalr ra, 0(t0)
  li t0, SATP_SV39_AS2
  csrw satp, t0
  li t0, 0x40000000
  jalr ra, 0(t0)
  li t0, SATP_SV39_AS1
  csrw satp, t0
  li s4, 0x40000000
  li s3, 6
  jal ra, repeat_call
  # address space 2 runs its loop until its lines hit
  li t0, SATP_SV39_AS2
  csrw satp, t0
  li s4, 0x40000000 + HOT_OFFSET
  li s3, 12
  jal ra, repeat_call
  # remap address space 1 and fence it alone
  li t0, SATP_SV39_AS1
  csrw satp, t0
  la t0, level0_as1
  li t1, (0x8003e << 10) | PTE_CODE
  sd t1, 0(t0)
  li t0, 1
  sfence.vma zero, t0
  # one block per cycle at most, so the sweep is over at the next satp write
  li t1, 128
3:
  addi t1, t1, -1
  bnez t1, 3b
  # new lines of address space 1 take free ways of the set of that loop
  .irp n, 1, 2
  jal ra, fill_\n
  .endr
  # lines of address space 2 written before the fence must still hit
  li t0, SATP_SV39_AS2
  csrw satp, t0
  li s4, 0x40000000 + HOT_OFFSET
  li s3, 16
  jal ra, repeat_call
  # address space 1 now runs code E at 0x40000000, which its old line must not serve
  li t0, SATP_SV39_AS1
  csrw satp, t0
  li s4, 0x40000000
  li s3, 4
  jal ra, repeat_call
  # restore for the next pass
  la t0, level0_as1
  li t1, (0x8003a << 10) | PTE_CODE
  sd t1, 0(t0)
  li t0, 1
  sfence.vma zero, t0
  addi s1, s1, -1
  bnez s1, 2b
  j finish

  # calls the code at s4, s3 times
  .balign 64
repeat_call:
  mv s5, ra
1:
  jalr ra, 0(s4)
  addi s3, s3, -1
  bnez s3, 1b
  jr s5

  # one window in the micro-op cache set of that loop per 2 KiB, each with
  # its own key
  .irp n, 1, 2
  .balign 2048
  .skip HOT_OFFSET & 0x7e0
fill_\n:
  addi t2, t2, \n
  ret
  .endr

  # fetch faults return to ra in the trapping mode, ecall continues at a6 in mode a7
  .balign 4
m_trap:
  csrr t6, mcause
  li t5, 1
  beq t6, t5, 3f
  li t5, 12
  beq t6, t5, 3f
  csrw mepc, a6
  li t5, 0x1800
  csrc mstatus, t5
  slli t5, a7, 11
  csrs mstatus, t5
  mret
3:
  csrw mepc, ra
  mret

  .section .pt, "awx", @progbits
root_as1:
  .dword 0
  .dword (0x80033 << 10) | PTE_BRANCH
  .dword (0x80031 << 10) | PTE_BRANCH
  .balign 4096
level1_low:
  .dword (0x80032 << 10) | PTE_BRANCH
  .balign 4096
level0_low:
  .set page, 0x80000
  .rept 64
  .if page == 0x80038
  .dword (0x80039 << 10) | PTE_GLOBAL
  .else
  .dword (page << 10) | PTE_GLOBAL
  .endif
  .set page, page + 1
  .endr
  .balign 4096
level1_as1:
  .dword (0x80034 << 10) | PTE_BRANCH
  .balign 4096
level0_as1:
  .dword (0x8003a << 10) | PTE_CODE
  .balign 4096
root_as2:
  .dword 0
  .dword (0x80036 << 10) | PTE_BRANCH
  .dword (0x80031 << 10) | PTE_BRANCH
  .balign 4096
level1_as2:
  .dword (0x80037 << 10) | PTE_BRANCH
  .balign 4096
level0_as2:
  .dword (0x8003b << 10) | PTE_CODE
  .balign 4096
code_a:
  addi a1, a1, 1
  ret
  .balign 4096
code_b:
  addi a2, a2, 1
  ret
  .balign 4096
code_c:
  li t1, 4
1:
  addi a3, a3, 1
  addi t1, t1, -1
  bnez t1, 1b
  ret
  .balign 4096
code_d:
  addi a4, a4, 1
  ret
  . = code_d + HOT_OFFSET
  li t1, 8
1:
  addi a4, a4, 2
  addi t1, t1, -1
  bnez t1, 1b
  ret
  .balign 4096
root_sv48:
  .dword (0x8003d << 10) | PTE_BRANCH
  .balign 4096
level2_sv48:
  .dword 0
  .dword 0
  .dword (0x80000 << 10) | PTE_GIGA
  .balign 4096
code_e:
  li t1, 4
1:
  addi a5, a5, 1
  addi t1, t1, -1
  bnez t1, 1b
  ret
