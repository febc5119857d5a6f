#!/usr/bin/env python3
import os
import random
import subprocess
import sys
import tempfile

AS = "riscv64-unknown-elf-as"
OBJCOPY = "riscv64-unknown-elf-objcopy"
OBJDUMP = "riscv64-unknown-elf-objdump"

XREG = ["x%d" % i for i in range(32)]
CREG = ["x%d" % i for i in range(8, 16)]
FREG = ["f%d" % i for i in range(32)]
CFREG = ["f%d" % i for i in range(8, 16)]


def nz(rng, lo, hi, step=1):
    while True:
        v = rng.randrange(lo, hi + 1, step)
        if v != 0:
            return v


def pair_lines(rng):
    """compressed form and its expansion, as assembler source"""
    pick = rng.choice
    out = []
    for _ in range(40):
        rd = pick(XREG[1:])
        rdn = pick([r for r in XREG[1:] if r != "x2"])
        rs2 = pick(XREG[1:])
        cd = pick(CREG)
        cs = pick(CREG)
        fd = pick(FREG)
        cf = pick(CFREG)
        imm6 = rng.randrange(-32, 32)
        nzimm6 = nz(rng, -32, 31)
        shamt = rng.randrange(1, 64)
        out += [
            ("c.addi4spn %s, x2, %d" % (cd, nz(rng, 4, 1020, 4)), "addi %s, x2, %d"),
            ("c.fld %s, %d(%s)" % (cf, rng.randrange(0, 256, 8), cs), "fld"),
            ("c.lw %s, %d(%s)" % (cd, rng.randrange(0, 128, 4), cs), "lw"),
            ("c.ld %s, %d(%s)" % (cd, rng.randrange(0, 256, 8), cs), "ld"),
            ("c.fsd %s, %d(%s)" % (cf, rng.randrange(0, 256, 8), cs), "fsd"),
            ("c.sw %s, %d(%s)" % (cd, rng.randrange(0, 128, 4), cs), "sw"),
            ("c.sd %s, %d(%s)" % (cd, rng.randrange(0, 256, 8), cs), "sd"),
            ("c.addi %s, %d" % (rd, nzimm6), "addi %s, %s, %d"),
            ("c.addiw %s, %d" % (rd, imm6), "addiw %s, %s, %d"),
            ("c.li %s, %d" % (rd, imm6), "addi %s, x0, %d"),
            ("c.addi16sp x2, %d" % nz(rng, -512, 496, 16), "addi x2, x2, %d"),
            ("c.lui %s, %d" % (rdn, pick([nz(rng, 1, 31), rng.randrange(0xfffe0, 0x100000)])),
             "lui %s, %d"),
            ("c.srli %s, %d" % (cd, shamt), "srli %s, %s, %d"),
            ("c.srai %s, %d" % (cd, shamt), "srai %s, %s, %d"),
            ("c.andi %s, %d" % (cd, imm6), "andi %s, %s, %d"),
            ("c.sub %s, %s" % (cd, cs), "sub %s, %s, %s"),
            ("c.xor %s, %s" % (cd, cs), "xor %s, %s, %s"),
            ("c.or %s, %s" % (cd, cs), "or %s, %s, %s"),
            ("c.and %s, %s" % (cd, cs), "and %s, %s, %s"),
            ("c.subw %s, %s" % (cd, cs), "subw %s, %s, %s"),
            ("c.addw %s, %s" % (cd, cs), "addw %s, %s, %s"),
            ("c.j .%+d" % nz(rng, -2048, 2046, 2), "jal x0, .%+d"),
            ("c.beqz %s, .%+d" % (cs, nz(rng, -256, 254, 2)), "beq %s, x0, .%+d"),
            ("c.bnez %s, .%+d" % (cs, nz(rng, -256, 254, 2)), "bne %s, x0, .%+d"),
            ("c.slli %s, %d" % (rd, shamt), "slli %s, %s, %d"),
            ("c.fldsp %s, %d(x2)" % (fd, rng.randrange(0, 512, 8)), "fld"),
            ("c.lwsp %s, %d(x2)" % (rd, rng.randrange(0, 256, 4)), "lw"),
            ("c.ldsp %s, %d(x2)" % (rd, rng.randrange(0, 512, 8)), "ld"),
            ("c.jr %s" % rd, "jalr x0, 0(%s)"),
            ("c.mv %s, %s" % (rd, rs2), "add %s, x0, %s"),
            ("c.jalr %s" % rd, "jalr x1, 0(%s)"),
            ("c.add %s, %s" % (rd, rs2), "add %s, %s, %s"),
            ("c.fsdsp %s, %d(x2)" % (fd, rng.randrange(0, 512, 8)), "fsd"),
            ("c.swsp %s, %d(x2)" % (rd, rng.randrange(0, 256, 4)), "sw"),
            ("c.sdsp %s, %d(x2)" % (rd, rng.randrange(0, 512, 8)), "sd"),
        ]
    out.append(("c.nop", "addi x0, x0, 0"))
    out.append(("c.ebreak", "ebreak"))
    lines = []
    for short, full in out:
        lines.append((short, expand(short, full)))
    return lines


def expand(short, full):
    """spell the 32-bit form from the operands of the compressed one"""
    mnem, _, rest = short.partition(" ")
    ops = [o.strip() for o in rest.split(",")] if rest else []
    if "%" not in full:
        # memory forms keep their operand text
        return "%s %s" % (full, rest) if ops else full
    if mnem in ("c.addi4spn",):
        return full % (ops[0], int(ops[2]))
    if mnem in ("c.addi", "c.addiw", "c.srli", "c.srai", "c.andi", "c.slli"):
        return full % (ops[0], ops[0], int(ops[1]))
    if mnem in ("c.sub", "c.xor", "c.or", "c.and", "c.subw", "c.addw", "c.add"):
        return full % (ops[0], ops[0], ops[1])
    if mnem == "c.li":
        return full % (ops[0], int(ops[1]))
    if mnem == "c.addi16sp":
        return full % int(ops[1])
    if mnem == "c.lui":
        return full % (ops[0], int(ops[1]))
    if mnem == "c.j":
        return full % int(ops[0][1:])
    if mnem in ("c.beqz", "c.bnez"):
        return full % (ops[0], int(ops[1][1:]))
    if mnem in ("c.jr", "c.jalr"):
        return full % ops[0]
    if mnem == "c.mv":
        return full % (ops[0], ops[1])
    raise ValueError(short)


def assemble(source, workdir):
    src = os.path.join(workdir, "pairs.s")
    obj = os.path.join(workdir, "pairs.o")
    binf = os.path.join(workdir, "pairs.bin")
    with open(src, "w") as f:
        f.write(source)
    subprocess.run([AS, "-march=rv64gc", "-o", obj, src], check=True)
    subprocess.run([OBJCOPY, "-O", "binary", "-j", ".text", obj, binf], check=True)
    with open(binf, "rb") as f:
        return f.read()


def build_pairs(rng, workdir, path):
    lines = pair_lines(rng)
    text = [".option norelax", ".text"]
    for short, full in lines:
        text += [".option rvc", short, ".option norvc", full]
    data = assemble("\n".join(text) + "\n", workdir)
    if len(data) != 6 * len(lines):
        sys.exit("FAIL assembler output has %d bytes, expected %d" % (len(data), 6 * len(lines)))
    with open(path, "w") as f:
        for i in range(len(lines)):
            short = int.from_bytes(data[6 * i:6 * i + 2], "little")
            full = int.from_bytes(data[6 * i + 2:6 * i + 6], "little")
            if short & 3 == 3 or full & 3 != 3:
                sys.exit("FAIL pair %d (%s) did not assemble to 16 + 32 bits" % (i, lines[i][0]))
            f.write("%04x %08x\n" % (short, full))


OPCODES = [0x03, 0x07, 0x0F, 0x13, 0x17, 0x1B, 0x23, 0x27, 0x2F, 0x33, 0x37, 0x3B, 0x43, 0x47,
           0x4B, 0x4F, 0x53, 0x63, 0x67, 0x6F, 0x73, 0x0B, 0x2B, 0x5B, 0x7B, 0x57, 0x77]


def random_word(rng):
    word = rng.getrandbits(32)
    kind = rng.randrange(8)
    op = rng.choice(OPCODES)
    word = (word & ~0x7F) | op
    if kind < 3:
        # sparse upper bits so funct7 and rs2 selectors hit their legal values
        word &= ~(0x7F << 25) | (rng.choice([0, 0x01, 0x20, 0x10, 0x09, 0x08, 0x18, 0x30]) << 25)
        word = (word & ~(0x7F << 25)) | ((word >> 25) & rng.choice([0x00, 0x01, 0x20, 0x7F])) << 25
    if kind == 3:
        word &= ~(0x1F << 20) | (rng.randrange(4) << 20)
    if kind == 4 and op == 0x73:
        word = rng.choice([0x00000073, 0x00100073, 0x10200073, 0x30200073, 0x10500073]) \
            ^ (rng.choice([0, 0, 1 << rng.randrange(7, 32)]))
    return word & 0xFFFFFFFF


def build_legal(rng, workdir, path, count):
    words = [random_word(rng) for _ in range(count)]
    parcels = list(range(0, 0x10000))
    parcels = [p for p in parcels if p & 3 != 3]
    binf = os.path.join(workdir, "legal.bin")
    with open(binf, "wb") as f:
        for w in words:
            f.write(w.to_bytes(4, "little"))
        for p in parcels:
            f.write(p.to_bytes(2, "little"))
    dump = subprocess.run([OBJDUMP, "-D", "-b", "binary", "-m", "riscv:rv64", "-M", "no-aliases",
                           binf], check=True, capture_output=True, text=True).stdout
    seen = {}
    for line in dump.splitlines():
        parts = line.split("\t")
        if len(parts) < 3 or not parts[0].strip().endswith(":"):
            continue
        addr = int(parts[0].strip()[:-1], 16)
        seen[addr] = parts[2].split()[0]
    with open(path, "w") as f:
        addr = 0
        for w in words:
            if addr not in seen:
                sys.exit("FAIL objdump gave no line for word at %x" % addr)
            f.write("%08x %d %s\n" % (w, 0 if seen[addr] in (".insn", ".4byte") else 1, seen[addr]))
            addr += 4
        for p in parcels:
            if addr not in seen:
                sys.exit("FAIL objdump gave no line for parcel at %x" % addr)
            f.write("%08x %d %s\n" % (p, 0 if seen[addr] in (".insn", ".2byte") else 1, seen[addr]))
            addr += 2


def main():
    outdir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = random.Random(seed)
    os.makedirs(outdir, exist_ok=True)
    with tempfile.TemporaryDirectory() as workdir:
        build_pairs(rng, workdir, os.path.join(outdir, "pairs.hex"))
        build_legal(rng, workdir, os.path.join(outdir, "legal.hex"), 30000)


if __name__ == "__main__":
    main()
