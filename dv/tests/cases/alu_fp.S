  .text
  .globl main
main:
  la s0, values
  li s1, 40
  li a0, 12345
  li a1, -77

loop:
  # integer multiply, divide and word forms
  mul a2, a0, a1
  mulh a3, a0, a1
  mulhu a4, a0, a1
  mulhsu a5, a0, a1
  div a6, a2, a1
  divu a7, a2, s1
  rem t0, a2, a1
  remu t1, a2, s1
  mulw t2, a0, a1
  divw t3, a2, a1
  divuw t4, a2, s1
  remw t0, a2, s1
  remuw t1, a2, s1
  addw t2, a0, a1
  subw t3, a0, a1
  sllw t4, a0, s1
  srlw t0, a1, s1
  sraw t1, a1, s1
  addiw t2, a0, -5
  slliw t3, a0, 7
  srliw t4, a1, 3
  sraiw t0, a1, 9
  sltu t1, a0, a1
  slt t2, a0, a1
  sltiu t3, a1, 100
  srai t4, a1, 13
  or t0, a0, a1
  and t1, a0, a1
  ori t2, a0, 0x55
  xori t3, a1, -1
  sra t4, a1, s1

  # single and double precision
  fcvt.d.l fa0, a0
  fcvt.d.l fa1, a1
  fadd.d fa2, fa0, fa1
  fsub.d fa3, fa0, fa1
  fmul.d fa4, fa2, fa3
  fdiv.d fa5, fa4, fa1
  fsqrt.d fa6, fa2
  fmadd.d fa7, fa0, fa1, fa2
  fmsub.d ft0, fa0, fa1, fa2
  fnmadd.d ft1, fa0, fa1, fa2
  fnmsub.d ft2, fa0, fa1, fa2
  fmin.d ft3, fa0, fa1
  fmax.d ft4, fa0, fa1
  fsgnj.d ft5, fa0, fa1
  fsgnjn.d ft6, fa0, fa1
  fsgnjx.d ft7, fa0, fa1
  feq.d t0, fa0, fa1
  flt.d t1, fa0, fa1
  fle.d t2, fa0, fa1
  fclass.d t3, fa5
  fcvt.s.d fs0, fa2
  fcvt.d.s fs1, fs0
  fadd.s fs2, fs0, fs0
  fmul.s fs3, fs2, fs0
  fmadd.s fs4, fs0, fs2, fs3
  fcvt.w.s t4, fs3, rtz
  fcvt.wu.d t0, fa2, rtz
  fcvt.l.d t1, fa4
  fcvt.s.w fs5, a1
  fmv.x.d t2, fa5
  fmv.d.x fs6, t2
  fmv.x.w t3, fs5
  fmv.w.x fs7, t3
  fsd fa7, 0(s0)
  fld fs8, 0(s0)
  fsw fs4, 8(s0)
  flw fs9, 8(s0)

  # atomics and csrs
  addi t4, s0, 16
  amoadd.d t0, a0, (t4)
  amoswap.w.aq t1, a1, (t4)
  amoor.d.rl t2, a0, (t4)
  lr.d t3, (t4)
  sc.d t0, a1, (t4)
  csrr t1, fcsr
  csrrwi t2, fflags, 0
  csrrsi t3, frm, 0
  csrrc t0, fflags, x0
  fence
  fence rw, w

  addi a0, a0, 101
  addi a1, a1, -3
  addi s1, s1, -1
  bnez s1, loop
  ret

  .data
  .balign 16
values:
  .dword 0, 0, 0, 0
