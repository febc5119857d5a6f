#!/usr/bin/env python3
"""Write a seeded random program that mixes the control-flow cases of the directed programs."""

import argparse
import random

MASK64 = (1 << 64) - 1
LCG_MUL = 6364136223846793005
LCG_ADD = 1442695040888963407

# scratch registers of the fillers; s0 points to a scratch buffer
FILL_REGS = ["a0", "a1", "a2", "a3", "a4", "a6", "a7", "t3", "t4"]
FILL_RVC_REGS = ["a0", "a1", "a2", "a3", "a4", "a5"]
FILL_FP_REGS = ["fa0", "fa1", "fa2", "fa3"]


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.rvc = False
        self.labels = 0
        self.data = []

    def label(self, stem):
        self.labels += 1
        return f"{stem}_{self.labels}"

    def put(self, text):
        self.lines.append(text)

    def i32(self, text):
        if self.rvc:
            self.put("  .option norvc")
            self.rvc = False
        self.put("  " + text)
        return 4

    def i16(self, text):
        if not self.rvc:
            self.put("  .option rvc")
            self.rvc = True
        self.put("  " + text)
        return 2

    def here(self, name):
        self.put(f"{name}:")

    def align(self, boundary):
        # padding is laid down under norvc, so its size is known only from the boundary
        self.i32_mode()
        self.put(f"  .balign {boundary}")

    def i32_mode(self):
        if self.rvc:
            self.put("  .option norvc")
            self.rvc = False

    def dead_parcels(self, count):
        if count:
            self.put(f"  .fill {count}, 2, 0x0001")

    # one random instruction without effect on control flow, returns its size
    def filler(self, size=None):
        rng = self.rng
        if size is None:
            size = rng.choice([2, 2, 4, 4, 4])
        if size == 2:
            rd = rng.choice(FILL_RVC_REGS)
            rs = rng.choice(FILL_RVC_REGS)
            kind = rng.randrange(10)
            if kind == 0:
                return self.i16(f"c.addi {rd}, {rng.choice([-7, -1, 1, 3, 9, 31])}")
            if kind == 1:
                return self.i16(f"c.mv {rd}, {rs}")
            if kind == 2:
                return self.i16(f"c.add {rd}, {rs}")
            if kind == 3:
                return self.i16(f"c.slli {rd}, {rng.randrange(1, 63)}")
            if kind == 4:
                return self.i16(f"c.srli {rd}, {rng.randrange(1, 63)}")
            if kind == 5:
                return self.i16(f"c.li {rd}, {rng.randrange(-32, 32)}")
            if kind == 6:
                return self.i16(f"c.xor {rd}, {rs}")
            if kind == 7:
                return self.i16(f"c.ld {rd}, {8 * rng.randrange(32)}(s0)")
            if kind == 8:
                return self.i16(f"c.sd {rs}, {8 * rng.randrange(32)}(s0)")
            return self.i16(f"c.addiw {rd}, {rng.randrange(-32, 32)}")
        rd = rng.choice(FILL_REGS)
        rs1 = rng.choice(FILL_REGS)
        rs2 = rng.choice(FILL_REGS)
        kind = rng.randrange(12)
        if kind == 0:
            return self.i32(f"add {rd}, {rs1}, {rs2}")
        if kind == 1:
            return self.i32(f"xori {rd}, {rs1}, {rng.randrange(-2048, 2048)}")
        if kind == 2:
            return self.i32(f"lui {rd}, {rng.randrange(1 << 20):#x}")
        if kind == 3:
            return self.i32(f"mul {rd}, {rs1}, {rs2}")
        if kind == 4:
            return self.i32(f"sraiw {rd}, {rs1}, {rng.randrange(32)}")
        if kind == 5:
            return self.i32(f"ld {rd}, {8 * rng.randrange(32)}(s0)")
        if kind == 6:
            return self.i32(f"sw {rs2}, {4 * rng.randrange(64)}(s0)")
        if kind == 7:
            fd, fa, fb = (rng.choice(FILL_FP_REGS) for _ in range(3))
            return self.i32(f"fadd.d {fd}, {fa}, {fb}")
        if kind == 8:
            return self.i32(f"sltu {rd}, {rs1}, {rs2}")
        if kind == 9:
            return self.i32(f"auipc {rd}, {rng.randrange(1 << 20):#x}")
        if kind == 10:
            return self.i32(f"addi {rd}, {rs1}, {rng.randrange(-2048, 2048)}")
        return self.i32(f"divuw {rd}, {rs1}, {rs2}")

    def fillers(self, low, high):
        size = 0
        for _ in range(self.rng.randrange(low, high + 1)):
            size += self.filler()
        return size

    # executed padding of exactly the given number of bytes
    def pad(self, size):
        while size >= 4 and self.rng.random() < 0.6:
            size -= self.filler(4)
        while size > 0:
            size -= self.filler(2)

    # a pair that the decoder fuses when both first parcels lie in one window, as
    # (size, text) items
    def plan_pair(self):
        rng = self.rng
        kind = rng.randrange(5)
        if kind == 0:
            rd = rng.choice(FILL_REGS)
            return [(4, f"lui {rd}, {rng.randrange(1, 1 << 20):#x}"),
                    (4, f"addi {rd}, {rd}, {rng.randrange(-2048, 2048)}")]
        if kind == 1:
            rd = rng.choice(FILL_RVC_REGS)
            return [(2, f"c.lui {rd}, {rng.randrange(1, 32)}"),
                    (2, f"c.addi {rd}, {rng.choice([-5, 1, 7])}")]
        if kind == 2:
            rd = rng.choice(FILL_REGS)
            return [(4, f"slli {rd}, {rd}, {rng.randrange(1, 64)}"),
                    (4, f"srli {rd}, {rd}, {rng.randrange(1, 64)}")]
        if kind == 3:
            rd = rng.choice(FILL_RVC_REGS)
            return [(2, f"c.slli {rd}, {rng.randrange(1, 64)}"),
                    (2, f"c.srli {rd}, {rng.randrange(1, 64)}")]
        # lui and addiw, which is never fused
        rd = rng.choice(FILL_REGS)
        return [(4, f"lui {rd}, {rng.randrange(1, 1 << 20):#x}"),
                (4, f"addiw {rd}, {rd}, {rng.randrange(-2048, 2048)}")]

    def emit(self, items):
        size = 0
        for width, text in items:
            size += self.i32(text) if width == 4 else self.i16(text)
        return size

    def fusable_pair(self):
        return self.emit(self.plan_pair())


# The generator follows the program's control flow on its own copy of the registers that
# decide it, and sums the constants that each path adds to s7.
class State:
    def __init__(self, seed_value):
        self.lcg = seed_value
        self.history = 0
        self.signature = 0
        self.iteration = 0
        self.loop = 0
        self.remap = 0

    def step(self):
        self.lcg = (self.lcg * LCG_MUL + LCG_ADD) & MASK64

    def add(self, value):
        self.signature = (self.signature + value) & MASK64


def signature_constant(rng):
    return rng.randrange(1, 2048)


# segments: each writes its code and returns a function that runs it on the State


def seg_branch(prog, functions, in_loop):
    rng = prog.rng
    skip = prog.label("skip")
    source = rng.choice(["lcg", "lcg", "lcg", "copy", "iter"] + (["loop", "loop"] if in_loop else []))
    shift = rng.randrange(8, 56)
    mask = rng.choice([1, 1, 3, 7, 15])
    depth = rng.randrange(1, 20)
    cond = rng.choice(["beqz", "bnez", "blt", "bgeu", "c.beqz", "c.bnez"])
    taken_add = signature_constant(rng)
    fall_add = signature_constant(rng)
    straddle = rng.random() < 0.2

    if source == "lcg":
        prog.i32("mul s2, s2, s3")
        prog.i32("add s2, s2, s4")
        prog.i32(f"srli t0, s2, {shift}")
        prog.i32(f"andi t0, t0, {mask}")
        prog.i32("snez t1, t0")
        prog.i32("slli s6, s6, 1")
        prog.i32("or s6, s6, t1")
    elif source == "copy":
        prog.i32(f"srli t0, s6, {depth}")
        prog.i32("andi t0, t0, 1")
    elif source == "iter":
        prog.i32(f"andi t0, s10, {mask}")
    else:
        prog.i32(f"andi t0, s9, {mask}")
    if straddle:
        # the branch starts in the window's last parcel
        prog.align(32)
        prog.pad(28 if cond.startswith("c.") else 30)
    if cond.startswith("c."):
        prog.i16("c.mv a5, t0")
    if cond == "beqz":
        prog.i32(f"beqz t0, {skip}")
    elif cond == "bnez":
        prog.i32(f"bnez t0, {skip}")
    elif cond == "blt":
        prog.i32(f"blt t0, s5, {skip}")
    elif cond == "bgeu":
        prog.i32(f"bgeu t0, s5, {skip}")
    elif cond == "c.beqz":
        prog.i16(f"c.beqz a5, {skip}")
    else:
        prog.i16(f"c.bnez a5, {skip}")
    prog.fillers(0, 4)
    if rng.random() < 0.3:
        prog.fusable_pair()
    prog.i32(f"addi s7, s7, {fall_add}")
    prog.here(skip)
    prog.i32(f"addi s7, s7, {taken_add}")

    def run(state):
        if source == "lcg":
            state.step()
            value = (state.lcg >> shift) & mask
            state.history = ((state.history << 1) | (value != 0)) & MASK64
        elif source == "copy":
            value = (state.history >> depth) & 1
        elif source == "iter":
            value = state.iteration & mask
        else:
            value = state.loop & mask
        if cond in ("beqz", "c.beqz"):
            taken = value == 0
        elif cond in ("bnez", "c.bnez"):
            taken = value != 0
        elif cond == "blt":
            taken = value < 2
        else:
            taken = value >= 2
        if not taken:
            state.add(fall_add)
        state.add(taken_add)
    return run


def function_entry(prog, name):
    # entry at a random parcel of a window, behind dead padding
    prog.align(32)
    prog.dead_parcels(prog.rng.randrange(16))
    prog.here(name)


def emit_call(prog, target):
    kind = prog.rng.randrange(4)
    if kind == 0:
        prog.i32(f"jal ra, {target}")
    elif kind == 1:
        prog.i32(f"la a6, {target}")
        prog.i16("c.jalr a6")
    else:
        # auipc and jalr on ra, a fusable pair
        prog.i32(f"call {target}")


def emit_return(prog):
    if prog.rng.random() < 0.5:
        prog.i16("c.jr ra")
    else:
        prog.i32("ret")


def seg_calls(prog, functions, in_loop):
    rng = prog.rng
    depth = rng.randrange(1, 5)
    names = [prog.label("fn") for _ in range(depth)]
    adds = [signature_constant(rng) for _ in range(depth)]

    def body(out, level):
        function_entry(out, names[level])
        last = level == depth - 1
        if not last:
            out.i32("addi sp, sp, -16")
            out.i32("sd ra, 8(sp)")
        out.fillers(0, 5)
        out.i32(f"addi s7, s7, {adds[level]}")
        if not last:
            emit_call(out, names[level + 1])
            out.fillers(0, 2)
            out.i32("ld ra, 8(sp)")
            out.i32("addi sp, sp, 16")
        emit_return(out)

    functions.append(lambda out: [body(out, level) for level in range(depth)])
    emit_call(prog, names[0])

    def run(state):
        for value in adds:
            state.add(value)
    return run


def seg_recurse(prog, functions, in_loop, base=None):
    rng = prog.rng
    name = prog.label("rec")
    shift = rng.randrange(8, 56)
    if base is None:
        base = rng.choice([1, 4, 20, 30, 33])
    add = signature_constant(rng)

    def body(out):
        function_entry(out, name)
        done = out.label("rec_done")
        out.i32("addi sp, sp, -16")
        out.i32("sd ra, 8(sp)")
        out.fillers(0, 3)
        out.i32(f"addi s7, s7, {add}")
        out.i32("addi s8, s8, -1")
        out.i32(f"beqz s8, {done}")
        emit_call(out, name)
        out.here(done)
        out.i32("ld ra, 8(sp)")
        out.i32("addi sp, sp, 16")
        emit_return(out)

    functions.append(body)
    prog.i32("mul s2, s2, s3")
    prog.i32("add s2, s2, s4")
    prog.i32(f"srli s8, s2, {shift}")
    prog.i32("andi s8, s8, 15")
    prog.i32(f"addi s8, s8, {base}")
    emit_call(prog, name)

    def run(state):
        state.step()
        depth = ((state.lcg >> shift) & 15) + base
        for _ in range(depth):
            state.add(add)
    return run


def seg_indirect(prog, functions, in_loop):
    rng = prog.rng
    count = rng.choice([2, 4, 8])
    source = rng.choice(["lcg", "lcg", "iter"] + (["loop"] if in_loop else []))
    shift = rng.randrange(8, 56)
    call = rng.random() < 0.4
    table = prog.label("table")
    adds = [signature_constant(rng) for _ in range(count)]
    if source == "lcg":
        prog.i32("mul s2, s2, s3")
        prog.i32("add s2, s2, s4")
        prog.i32(f"srli t1, s2, {shift}")
        prog.i32(f"andi t1, t1, {count - 1}")
    elif source == "iter":
        prog.i32(f"andi t1, s10, {count - 1}")
    else:
        prog.i32(f"andi t1, s9, {count - 1}")
    prog.i32("slli t1, t1, 3")
    prog.i32(f"la t2, {table}")
    prog.i32("add t2, t2, t1")
    prog.i32("ld t2, 0(t2)")
    if call:
        names = [prog.label("case_fn") for _ in range(count)]

        def body(out):
            for name, value in zip(names, adds):
                function_entry(out, name)
                out.fillers(0, 3)
                out.i32(f"addi s7, s7, {value}")
                emit_return(out)

        functions.append(body)
        if rng.random() < 0.5:
            prog.i16("c.jalr t2")
        else:
            prog.i32("jalr ra, 0(t2)")
    else:
        names = [prog.label("case") for _ in range(count)]
        join = prog.label("join")
        if rng.random() < 0.5:
            prog.i16("c.jr t2")
        else:
            prog.i32("jr t2")
        for name, value in zip(names, adds):
            prog.i32_mode()
            prog.put(f"  .balign {rng.choice([2, 4, 8, 32])}")
            prog.here(name)
            prog.fillers(0, 3)
            prog.i32(f"addi s7, s7, {value}")
            if rng.random() < 0.5:
                prog.i16(f"c.j {join}")
            else:
                prog.i32(f"j {join}")
        prog.here(join)
    prog.data += ["  .balign 8", f"{table}:"] + [f"  .dword {name}" for name in names]

    def run(state):
        if source == "lcg":
            state.step()
            index = (state.lcg >> shift) & (count - 1)
        elif source == "iter":
            index = state.iteration & (count - 1)
        else:
            index = state.loop & (count - 1)
        state.add(adds[index])
    return run


def seg_window(prog, functions, in_loop, kind=None):
    # a fusable pair or a 32-bit instruction placed against a window end
    rng = prog.rng
    prog.align(32)
    if kind is None:
        kind = rng.randrange(4)
    pair = prog.plan_pair()
    if kind == 0:
        # pair that ends the window
        prog.pad(32 - pair[0][0] - pair[1][0] - 2 * rng.randrange(3))
        prog.emit(pair)
    elif kind == 1:
        # pair split by the window end
        prog.pad(32 - pair[0][0])
        prog.emit(pair)
    elif kind == 2:
        # straddler
        prog.pad(30)
        prog.filler(4)
    else:
        # straddler that is the first of a pair
        prog.pad(30)
        rd = rng.choice(FILL_REGS)
        prog.i32(f"lui {rd}, {rng.randrange(1, 1 << 20):#x}")
        prog.i32(f"addi {rd}, {rd}, 5")
    prog.fillers(0, 3)
    add = signature_constant(rng)
    prog.i32(f"addi s7, s7, {add}")

    def run(state):
        state.add(add)
    return run


def seg_trap(prog, functions, in_loop):
    prog.i32(prog.rng.choice(["ecall", "ebreak"]))
    add = signature_constant(prog.rng)
    prog.i32(f"addi s7, s7, {add}")

    def run(state):
        state.add(add)
    return run


def seg_patch(prog, functions, in_loop):
    # store a new immediate into an instruction of a function, FENCE.I, then call it
    rng = prog.rng
    name = prog.label("patched")
    slot = prog.label("slot")
    wide = rng.random() < 0.5
    base = rng.randrange(1, 1500) if wide else rng.randrange(1, 16)
    # the slot may sit at any parcel, so only its upper parcel is written when it is wide
    if wide:
        upper = ((base << 20) | (23 << 15)) >> 16
        prog.i32("slli t1, s10, 4")
    else:
        upper = (23 << 7) | (base << 2) | 0x1
        prog.i32("slli t1, s10, 2")
    prog.i32(f"li t2, {upper}")
    prog.i32("add t1, t1, t2")
    prog.i32(f"la t2, {slot}")
    prog.i32("sh t1, 2(t2)" if wide else "sh t1, 0(t2)")
    prog.i32("fence.i")
    emit_call(prog, name)

    def body(out):
        function_entry(out, name)
        out.fillers(0, 3)
        out.here(slot)
        if wide:
            out.i32(f"addi s7, s7, {base}")
        else:
            out.i16(f"c.addi s7, {base}")
        out.fillers(0, 2)
        emit_return(out)

    functions.append(body)

    def run(state):
        state.add(base + state.iteration)
    return run


def seg_sfence(prog, functions, in_loop):
    if prog.rng.random() < 0.5:
        prog.i32("sfence.vma")
    else:
        prog.i32(f"li a0, {prog.rng.randrange(1, 16)}")
        prog.i32("sfence.vma x0, a0")
    return lambda state: None


def seg_fence_i(prog, functions, in_loop):
    prog.i32("fence.i")
    return lambda state: None


def seg_loop(prog, functions, in_loop):
    rng = prog.rng
    count = rng.randrange(16, 64)
    head = prog.label("loop")
    prog.i32(f"li s9, {count}")
    prog.align(rng.choice([2, 4, 32]))
    prog.here(head)
    runs = []
    for _ in range(rng.randrange(2, 7)):
        prog.fillers(1, 6)
        kind = rng.random()
        if kind < 0.5:
            runs.append(seg_branch(prog, functions, True))
        elif kind < 0.65:
            runs.append(seg_indirect(prog, functions, True))
        elif kind < 0.8:
            runs.append(seg_calls(prog, functions, True))
        elif kind < 0.9:
            prog.fusable_pair()
    prog.i32("addi s9, s9, -1")
    prog.i32(f"bnez s9, {head}")

    def run(state):
        state.loop = count
        while True:
            for step in runs:
                step(state)
            state.loop -= 1
            if state.loop == 0:
                break
    return run


class ConflictSet:
    """Functions 16 KiB apart at one page offset, more than the I-cache ways of their set."""

    COUNT = 5

    def __init__(self, prog):
        rng = prog.rng
        self.names = [prog.label("conflict_fn") for _ in range(self.COUNT)]
        self.adds = [signature_constant(rng) for _ in self.names]
        self.offset = 2 * rng.randrange(2000)

    def write(self, prog):
        for name, add in zip(self.names, self.adds):
            prog.align(16384)
            prog.dead_parcels(self.offset // 2)
            prog.here(name)
            prog.fillers(2, 8)
            prog.i32(f"addi s7, s7, {add}")
            emit_return(prog)


def seg_conflict_loop(prog, functions, in_loop):
    # a loop over the conflicting functions, so their lines keep evicting each other
    rng = prog.rng
    count = rng.randrange(8, 24)
    head = prog.label("conflict_loop")
    order = rng.sample(range(ConflictSet.COUNT), ConflictSet.COUNT)
    prog.i32(f"li s9, {count}")
    prog.here(head)
    for index in order:
        emit_call(prog, prog.conflict.names[index])
        prog.fillers(0, 2)
    prog.i32("addi s9, s9, -1")
    prog.i32(f"bnez s9, {head}")
    total = sum(prog.conflict.adds)

    def run(state):
        state.add(total * count)
    return run


def deep_recursion(prog, functions, in_loop):
    # 33 to 48 levels, past the 32 entries of the return address stack
    return seg_recurse(prog, functions, in_loop, base=33)


def window_straddler(prog, functions, in_loop):
    return seg_window(prog, functions, in_loop, kind=prog.rng.choice([2, 3]))


class PageFunction:
    """Code that runs into the end of a page with an instruction in its last parcel."""

    def __init__(self, prog):
        rng = prog.rng
        self.name = prog.label("page_fn")
        self.leaf = prog.label("page_leaf")
        self.kind = rng.randrange(5)
        self.lead = rng.choice([24, 28, 40, 64]) if self.kind == 3 else rng.choice([8, 12, 16, 24, 40])
        self.add = signature_constant(rng)
        self.fall_add = signature_constant(rng)
        self.shift = rng.randrange(8, 56)

    def write(self, prog):
        rng = prog.rng
        prog.align(4096)
        prog.dead_parcels((4096 - self.lead) // 2)
        prog.here(self.name)
        if self.kind == 3:
            prog.i32("addi sp, sp, -16")
            prog.i32("sd ra, 8(sp)")
        if self.kind == 0:
            prog.pad(self.lead - 2)
            prog.filler(4)
        elif self.kind == 1:
            prog.pad(self.lead - 2)
            rd = rng.choice(FILL_REGS)
            prog.i32(f"lui {rd}, {rng.randrange(1, 1 << 20):#x}")
            prog.i32(f"addi {rd}, {rd}, -3")
        elif self.kind == 2:
            # a conditional branch across the page end
            skip = prog.label("page_skip")
            prog.i32("mul s2, s2, s3")
            prog.i32("add s2, s2, s4")
            prog.i32(f"srli t0, s2, {self.shift}")
            prog.i32("andi t0, t0, 1")
            prog.pad(self.lead - 2 - 16)
            prog.i32(f"beqz t0, {skip}")
            prog.i32(f"addi s7, s7, {self.fall_add}")
            prog.here(skip)
        elif self.kind == 3:
            # auipc and jalr of a call split by the page end, or the auipc across it
            prog.pad(self.lead - 8 - rng.choice([2, 4]))
            prog.i32(f"call {self.leaf}")
            prog.i32("ld ra, 8(sp)")
            prog.i32("addi sp, sp, 16")
        else:
            prog.pad(self.lead - 2)
            prog.i32(f"addi s7, s7, {self.fall_add}")
        prog.fillers(1, 4)
        prog.i32(f"addi s7, s7, {self.add}")
        emit_return(prog)
        if self.kind == 3:
            function_entry(prog, self.leaf)
            prog.fillers(0, 2)
            prog.i32(f"addi s7, s7, {self.fall_add}")
            emit_return(prog)

    def run(self, state):
        if self.kind == 2:
            state.step()
            if (state.lcg >> self.shift) & 1:
                state.add(self.fall_add)
        elif self.kind in (3, 4):
            state.add(self.fall_add)
        state.add(self.add)


# Translated mode. The image is mapped to itself by global 4 KiB leaves, and three more times
# by a 2 MiB, a 1 GiB and, under Sv48, a 512 GiB leaf. Two address spaces share these and
# differ in one page, and address space 1 has a page whose leaf the body rewrites. Data and
# stores stay on the identity mapping, because the back-end model applies stores at the
# address that Spike logs.
IMAGE_BASE = 0x80000000
IMAGE_PAGES = 256
PTE_POINTER = 0x01
PTE_GLOBAL_RWX = 0xEF
PTE_RWX = 0xCF
PTE_GLOBAL_R = 0xE3
PTE_USER = 0x10
PTE_PPN_SHIFT = 10
SATP_MODE = {"sv39": 8, "sv48": 9}
SWITCH_VA = 0x40200000
REMAP_VA = 0x40201000
# 64 pages that map one page, and an unmapped page after them
MANY_VA = 0x40202000
MANY_PAGES = 64
MANY_FIRST_SLOT = 2
ALIAS_BASE = {"2m": 0x40000000, "1g": 0xC0000000, "512g": 0x8080000000}
ASID_MAIN = 1
ASID_OTHER = 2
TABLES = ["pt_top_as1", "pt_top_as2", "pt_root_as1", "pt_root_as2", "pt_l1_ident", "pt_l0_ident",
          "pt_l1_low_as1", "pt_l1_low_as2", "pt_l0_as1", "pt_l0_as2"]


class TwinPages:
    """Two pages with a function at one offset, run through one virtual page."""

    def __init__(self, prog, stem, pair_aligned):
        rng = prog.rng
        self.pages = [prog.label(stem) for _ in range(2)]
        self.adds = [signature_constant(rng) for _ in range(2)]
        self.offset = 2 * rng.randrange(1800)
        self.pair_aligned = pair_aligned

    def write(self, prog):
        prog.align(8192 if self.pair_aligned else 4096)
        for page, add in zip(self.pages, self.adds):
            prog.align(4096)
            prog.here(page)
            prog.dead_parcels(self.offset // 2)
            prog.fillers(1, 6)
            prog.i32(f"addi s7, s7, {add}")
            emit_return(prog)


class ManyPage:
    """A page whose last parcel and first parcel hold the two halves of one 32-bit
    instruction, so that through consecutive virtual pages that map it a function at its end
    runs on at its start."""

    def __init__(self, prog):
        rng = prog.rng
        self.lead = rng.choice([12, 16, 24])
        self.adds = [signature_constant(rng) for _ in range(3)]

    def entry_va(self, page):
        return MANY_VA + 4096 * page + 4096 - self.lead

    def write(self, prog):
        encoding = (self.adds[1] << 20) | (23 << 15) | (23 << 7) | 0x13
        prog.align(4096)
        prog.here("vm_many_page")
        prog.put(f"  .half {encoding >> 16:#x}")
        prog.fillers(0, 3)
        prog.i32(f"addi s7, s7, {self.adds[2]}")
        emit_return(prog)
        prog.i32_mode()
        prog.put(f"  .org vm_many_page + {4096 - self.lead}")
        prog.pad(self.lead - 6)
        prog.i32(f"addi s7, s7, {self.adds[0]}")
        # addi s7, s7 with its upper half at the start of the page
        prog.put(f"  .half {encoding & 0xFFFF:#x}")


class FaultPages:
    """A page without X and an unmapped page, each behind a page that ends in a function
    whose last instruction crosses into it."""

    def __init__(self, prog):
        rng = prog.rng
        self.lead = [prog.label("vm_lead") for _ in range(2)]
        self.straddle = [prog.label("vm_straddle_fn") for _ in range(2)]
        self.adds = [signature_constant(rng) for _ in range(2)]
        self.sizes = [rng.choice([12, 16, 24, 40]) for _ in range(2)]
        self.targets = ["vm_nx_page", "vm_unmapped_page"]

    def write(self, prog):
        for lead, name, add, size, target in zip(self.lead, self.straddle, self.adds, self.sizes,
                                                  self.targets):
            prog.align(4096)
            prog.here(lead)
            prog.dead_parcels((4096 - size) // 2)
            prog.here(name)
            prog.pad(size - 8)
            prog.i32(f"addi s7, s7, {add}")
            prog.filler(2)
            # the 32-bit instruction in the last parcel faults in its upper half
            prog.filler(4)
            prog.here(target)
            prog.put("  .fill 2047, 2, 0x0001")


def vm_pte(prog, reg, label, flags):
    prog.i32(f"la {reg}, {label}")
    prog.i32(f"srli {reg}, {reg}, 12")
    prog.i32(f"slli {reg}, {reg}, {PTE_PPN_SHIFT}")
    prog.i32(f"ori {reg}, {reg}, {flags}")


def vm_store_pte(prog, table, index, label, flags):
    vm_pte(prog, "t1", label, flags)
    prog.i32(f"la t0, {table} + {8 * index}")
    prog.i32("sd t1, 0(t0)")


# identity leaf of the page that holds label
def vm_ident_slot(prog, reg, label):
    prog.i32(f"la {reg}, {label}")
    prog.i32(f"srli {reg}, {reg}, 12")
    prog.i32(f"slli {reg}, {reg}, 3")
    prog.i32("la t2, pt_l0_ident")
    prog.i32(f"add {reg}, {reg}, t2")
    prog.i32(f"li t2, {(IMAGE_BASE >> 12) * 8}")
    prog.i32(f"sub {reg}, {reg}, t2")


def vm_setup(prog, mode):
    # machine mode: trap vector, pmp, tables, satp, then supervisor mode at vm_body
    prog.i32("la t0, vm_trap")
    prog.i32("csrw mtvec, t0")
    prog.i32("li t0, -1")
    prog.i32("csrw pmpaddr0, t0")
    prog.i32("li t0, 0x1f")
    prog.i32("csrw pmpcfg0, t0")

    loop = prog.label("vm_ident")
    prog.i32("la t0, pt_l0_ident")
    prog.i32(f"li t1, {((IMAGE_BASE >> 12) << PTE_PPN_SHIFT) | PTE_GLOBAL_RWX:#x}")
    prog.i32(f"li t2, {IMAGE_PAGES}")
    prog.i32(f"li t3, {1 << PTE_PPN_SHIFT:#x}")
    prog.here(loop)
    prog.i32("sd t1, 0(t0)")
    prog.i32("add t1, t1, t3")
    prog.i32("addi t0, t0, 8")
    prog.i32("addi t2, t2, -1")
    prog.i32(f"bnez t2, {loop}")

    # user pages
    loop = prog.label("vm_user")
    vm_ident_slot(prog, "t0", "vm_user_lo")
    vm_ident_slot(prog, "t3", "vm_user_hi")
    prog.here(loop)
    prog.i32("ld t1, 0(t0)")
    prog.i32(f"ori t1, t1, {PTE_USER:#x}")
    prog.i32("sd t1, 0(t0)")
    prog.i32("addi t0, t0, 8")
    prog.i32(f"bne t0, t3, {loop}")

    # holes for the fault segments
    vm_ident_slot(prog, "t0", "vm_unmapped_page")
    prog.i32("sd zero, 0(t0)")
    vm_ident_slot(prog, "t0", "vm_nx_page")
    vm_pte(prog, "t1", "vm_nx_page", PTE_GLOBAL_R)
    prog.i32("sd t1, 0(t0)")

    giga_leaf = ((IMAGE_BASE >> 12) << PTE_PPN_SHIFT) | PTE_GLOBAL_RWX
    vm_store_pte(prog, "pt_l1_ident", 0, "pt_l0_ident", PTE_POINTER)
    for asid, other in ((1, "as1"), (2, "as2")):
        vm_store_pte(prog, f"pt_root_{other}", 1, f"pt_l1_low_{other}", PTE_POINTER)
        vm_store_pte(prog, f"pt_root_{other}", 2, "pt_l1_ident", PTE_POINTER)
        prog.i32(f"li t1, {giga_leaf:#x}")
        prog.i32(f"la t0, pt_root_{other} + 24")
        prog.i32("sd t1, 0(t0)")
        prog.i32(f"la t0, pt_l1_low_{other}")
        prog.i32("sd t1, 0(t0)")
        vm_store_pte(prog, f"pt_l1_low_{other}", 1, f"pt_l0_{other}", PTE_POINTER)
        vm_store_pte(prog, f"pt_l0_{other}", 0, prog.switch.pages[asid - 1], PTE_RWX)
        if mode == "sv48":
            vm_store_pte(prog, f"pt_top_{other}", 0, f"pt_root_{other}", PTE_POINTER)
            prog.i32(f"li t1, {PTE_GLOBAL_RWX:#x}")
            prog.i32(f"la t0, pt_top_{other} + 8")
            prog.i32("sd t1, 0(t0)")
    vm_store_pte(prog, "pt_l0_as1", 1, prog.remap.pages[0], PTE_RWX)

    loop = prog.label("vm_many")
    vm_pte(prog, "t1", "vm_many_page", PTE_GLOBAL_RWX)
    prog.i32(f"la t0, pt_l0_as1 + {8 * MANY_FIRST_SLOT}")
    prog.i32(f"la t3, pt_l0_as2 + {8 * MANY_FIRST_SLOT}")
    prog.i32(f"li t2, {MANY_PAGES}")
    prog.here(loop)
    prog.i32("sd t1, 0(t0)")
    prog.i32("sd t1, 0(t3)")
    prog.i32("addi t0, t0, 8")
    prog.i32("addi t3, t3, 8")
    prog.i32("addi t2, t2, -1")
    prog.i32(f"bnez t2, {loop}")

    root = "pt_top" if mode == "sv48" else "pt_root"
    for asid in (ASID_MAIN, ASID_OTHER):
        prog.i32(f"la t1, {root}_as{asid}")
        prog.i32("srli t1, t1, 12")
        prog.i32(f"li t0, {(SATP_MODE[mode] << 60) | (asid << 44):#x}")
        prog.i32("or t1, t1, t0")
        prog.i32(f"la t0, vm_satp_as{asid}")
        prog.i32("sd t1, 0(t0)")
    prog.i32(f"la t0, vm_satp_as{ASID_MAIN}")
    prog.i32("ld t1, 0(t0)")
    prog.i32("csrw satp, t1")
    prog.i32("sfence.vma")
    prog.i32("la t0, vm_body")
    prog.i32("csrw mepc, t0")
    prog.i32("li t0, 0x1800")
    prog.i32("csrc mstatus, t0")
    prog.i32("li t0, 0x800")
    prog.i32("csrs mstatus, t0")
    prog.i32("mret")
    prog.here("vm_body")


def vm_trap(prog):
    # fetch faults return to ra, an ecall from user mode to ra in supervisor mode, every other
    # trap (ecall, ebreak) past its 32-bit instruction
    prog.align(4)
    prog.here("vm_trap")
    fetch = prog.label("vm_trap_fetch")
    user = prog.label("vm_trap_user")
    prog.i32("csrr t6, mcause")
    prog.i32("li t5, 8")
    prog.i32(f"beq t6, t5, {user}")
    prog.i32("li t5, 1")
    prog.i32(f"beq t6, t5, {fetch}")
    prog.i32("li t5, 12")
    prog.i32(f"beq t6, t5, {fetch}")
    prog.i32("csrr t6, mepc")
    prog.i32("addi t6, t6, 4")
    prog.i32("csrw mepc, t6")
    prog.i32("mret")
    prog.here(user)
    prog.i32("li t5, 0x1800")
    prog.i32("csrc mstatus, t5")
    prog.i32("li t5, 0x800")
    prog.i32("csrs mstatus, t5")
    prog.here(fetch)
    prog.i32("csrw mepc, ra")
    prog.i32("mret")


def vm_user_write(prog):
    # user functions touch no memory, because the data pages are supervisor pages
    prog.align(4096)
    prog.here("vm_user_lo")
    for name, items, add in prog.user:
        function_entry(prog, name)
        prog.emit(items)
        prog.i32(f"addi s7, s7, {add}")
        prog.i32("ecall")
    prog.align(4096)
    prog.here("vm_user_hi")


def seg_vm_user(prog, functions, in_loop):
    # sret into a user function, whose ecall returns to ra in supervisor mode
    rng = prog.rng
    name = prog.label("user_fn")
    back = prog.label("user_back")
    items = []
    for _ in range(rng.randrange(1, 8)):
        rd = rng.choice(FILL_RVC_REGS)
        kind = rng.randrange(5)
        if kind == 0:
            items.append((2, f"c.addi {rd}, {rng.choice([-3, 1, 5])}"))
        elif kind == 1:
            items.append((2, f"c.mv {rd}, {rng.choice(FILL_RVC_REGS)}"))
        elif kind == 2:
            items.append((4, f"xori {rd}, {rd}, {rng.randrange(-2048, 2048)}"))
        elif kind == 3:
            items += prog.plan_pair()
        else:
            items.append((4, f"mul {rd}, {rd}, {rng.choice(FILL_RVC_REGS)}"))
    add = signature_constant(rng)
    prog.user.append((name, items, add))
    prog.i32(f"la t0, {name}")
    prog.i32("csrw sepc, t0")
    prog.i32("li t0, 0x100")
    prog.i32("csrc sstatus, t0")
    prog.i32(f"la ra, {back}")
    prog.i32("sret")
    prog.here(back)

    def run(state):
        state.add(add)
    return run


def vm_data(prog):
    prog.put("  .balign 8")
    for asid in (ASID_MAIN, ASID_OTHER):
        prog.put(f"vm_satp_as{asid}:")
        prog.put("  .dword 0")
    for table in TABLES:
        prog.put("  .balign 4096")
        prog.put(f"{table}:")
        prog.put("  .fill 512, 8, 0")


def vm_far_call(prog, target, delta):
    prog.i32(f"la t0, {target}")
    if delta:
        prog.i32(f"li t1, {delta:#x}")
        prog.i32("add t0, t0, t1")
    prog.i32("jalr ra, 0(t0)")


def vm_call_va(prog, address):
    prog.i32(f"li t0, {address:#x}")
    prog.i32("jalr ra, 0(t0)")


def seg_vm_alias(prog, functions, in_loop, size=None):
    # a call chain entered through a superpage alias of its code, and sometimes at its own
    # address too
    rng = prog.rng
    if size is None:
        size = rng.choice([key for key in ALIAS_BASE if key != "512g" or prog.vm == "sv48"])
    delta = ALIAS_BASE[size] - IMAGE_BASE
    depth = rng.randrange(1, 4)
    names = [prog.label("alias_fn") for _ in range(depth)]
    adds = [signature_constant(rng) for _ in range(depth)]
    twice = rng.random() < 0.5

    def body(out):
        for level in range(depth):
            function_entry(out, names[level])
            last = level == depth - 1
            if not last:
                out.i32("addi sp, sp, -16")
                out.i32("sd ra, 8(sp)")
            out.fillers(0, 5)
            out.i32(f"addi s7, s7, {adds[level]}")
            if not last:
                emit_call(out, names[level + 1])
                out.fillers(0, 2)
                out.i32("ld ra, 8(sp)")
                out.i32("addi sp, sp, 16")
            emit_return(out)

    functions.append(body)
    vm_far_call(prog, names[0], delta)
    if twice:
        prog.fillers(0, 2)
        emit_call(prog, names[0])
    # a function that runs across a page end, inside one superpage here
    page = rng.choice(prog.pages) if rng.random() < 0.4 else None
    if page:
        vm_far_call(prog, page.name, delta)

    def run(state):
        for _ in range(2 if twice else 1):
            for value in adds:
                state.add(value)
        if page:
            page.run(state)
    return run


def seg_vm_switch(prog, functions, in_loop):
    # the same virtual page in the other address space, then back, without a fence
    switch = prog.switch
    add = signature_constant(prog.rng)
    prog.i32(f"la t0, vm_satp_as{ASID_OTHER}")
    prog.i32("ld t0, 0(t0)")
    prog.i32("csrw satp, t0")
    vm_call_va(prog, SWITCH_VA + switch.offset)
    prog.i32(f"la t0, vm_satp_as{ASID_MAIN}")
    prog.i32("ld t0, 0(t0)")
    prog.i32("csrw satp, t0")
    vm_call_va(prog, SWITCH_VA + switch.offset)
    prog.i32(f"addi s7, s7, {add}")

    def run(state):
        state.add(switch.adds[1])
        state.add(switch.adds[0])
        state.add(add)
    return run


def seg_vm_remap(prog, functions, in_loop):
    # run the page, swap its leaf between the two pages, fence and run it again
    remap = prog.remap
    scope = prog.rng.randrange(4)
    prog.fillers(0, 2)
    vm_call_va(prog, REMAP_VA + remap.offset)
    prog.i32("la t0, pt_l0_as1 + 8")
    prog.i32("ld t1, 0(t0)")
    prog.i32(f"xori t1, t1, {1 << PTE_PPN_SHIFT:#x}")
    prog.i32("sd t1, 0(t0)")
    if scope == 0:
        prog.i32("sfence.vma")
    elif scope == 1:
        prog.i32(f"li t2, {ASID_MAIN}")
        prog.i32("sfence.vma x0, t2")
    elif scope == 2:
        prog.i32(f"li t2, {REMAP_VA + remap.offset:#x}")
        prog.i32("sfence.vma t2, x0")
    else:
        prog.i32(f"li t2, {REMAP_VA:#x}")
        prog.i32(f"li t3, {ASID_MAIN}")
        prog.i32("sfence.vma t2, t3")
    vm_call_va(prog, REMAP_VA + remap.offset)

    def run(state):
        state.add(remap.adds[state.remap])
        state.remap ^= 1
        state.add(remap.adds[state.remap])
    return run


def seg_vm_many(prog, functions, in_loop):
    # calls through a run of the 64 pages that map one page, more than the ITLB holds over
    # the program, and sometimes through the last one, whose straddler then faults
    rng = prog.rng
    many = prog.many
    count = rng.randrange(4, 17)
    stride = rng.randrange(1, 4)
    first = rng.randrange(MANY_PAGES - 1 - (count - 1) * stride)
    fault = rng.random() < 0.5
    loop = prog.label("many_loop")
    add = signature_constant(rng)
    prog.i32(f"li s11, {many.entry_va(first):#x}")
    prog.i32(f"li s8, {count}")
    prog.here(loop)
    prog.i32("jalr ra, 0(s11)")
    prog.i32(f"li t0, {4096 * stride:#x}")
    prog.i32("add s11, s11, t0")
    prog.i32("addi s8, s8, -1")
    prog.i32(f"bnez s8, {loop}")
    if fault:
        vm_call_va(prog, many.entry_va(MANY_PAGES - 1))
    prog.i32(f"addi s7, s7, {add}")

    def run(state):
        for _ in range(count):
            for value in many.adds:
                state.add(value)
        if fault:
            state.add(many.adds[0])
        state.add(add)
    return run


def seg_vm_fault(prog, functions, in_loop, kind=None):
    # fetch faults that the handler returns from to ra
    rng = prog.rng
    faults = prog.faults
    if kind is None:
        kind = rng.randrange(4)
    add = signature_constant(rng)
    # the labels of the fault pages lie one parcel into the page
    if kind == 0:
        vm_far_call(prog, "vm_nx_page", min(2 * rng.randrange(2048), 4092))
    elif kind == 1:
        vm_far_call(prog, "vm_unmapped_page", min(2 * rng.randrange(2048), 4092))
    elif kind == 3:
        # a user page, which supervisor mode does not execute
        vm_far_call(prog, "vm_user_lo", 2 * rng.randrange(2048))
    else:
        which = rng.randrange(2)
        emit_call(prog, faults.straddle[which])
    prog.i32(f"addi s7, s7, {add}")

    def run(state):
        if kind == 2:
            state.add(faults.adds[which])
        state.add(add)
    return run


VM_SEGMENTS = [(seg_vm_alias, 3), (seg_vm_switch, 2), (seg_vm_remap, 2), (seg_vm_fault, 3),
               (seg_vm_user, 2), (seg_vm_many, 2)]

SEGMENTS = [(seg_branch, 30), (seg_calls, 8), (seg_recurse, 4), (seg_indirect, 8),
            (seg_window, 12), (seg_loop, 6), (seg_trap, 1), (seg_patch, 2), (seg_sfence, 1)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--segments", type=int, default=40)
    parser.add_argument("--iterations", type=int, default=6)
    parser.add_argument("--fence-i", type=int, default=1, help="FENCE.I segments in the body")
    parser.add_argument("--vm", choices=["sv39", "sv48"],
                        help="run the body in supervisor mode under this translation mode")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    prog = Program(rng)
    prog.vm = args.vm
    functions = []

    seed_value = rng.randrange(1, 1 << 62)
    state = State(seed_value)
    prog.put("  .option norelax")
    prog.put("  .option norvc")
    prog.put("  .text")
    prog.put("  .globl main")
    prog.align(4096)
    prog.here("main")
    prog.i32("addi sp, sp, -64")
    prog.i32("sd ra, 56(sp)")
    for index, reg in enumerate(["s0", "s1", "s2", "s3", "s4", "s5"]):
        prog.i32(f"sd {reg}, {8 * index}(sp)")
    prog.i32("la s0, scratch")
    prog.i32(f"li s1, {args.iterations}")
    prog.i32(f"li s2, {seed_value}")
    prog.i32(f"li s3, {LCG_MUL}")
    prog.i32(f"li s4, {LCG_ADD}")
    prog.i32("li s5, 2")
    for reg in ["s6", "s7", "s8", "s9", "s10"]:
        prog.i32(f"li {reg}, 0")
    if args.vm:
        prog.switch = TwinPages(prog, "vm_switch_page", False)
        prog.remap = TwinPages(prog, "vm_remap_page", True)
        prog.faults = FaultPages(prog)
        prog.many = ManyPage(prog)
        prog.user = []
        vm_setup(prog, args.vm)
    prog.here("outer")

    runs = []
    kinds = [seg for seg, weight in SEGMENTS + (VM_SEGMENTS if args.vm else [])
             for _ in range(weight)]
    pages = [PageFunction(prog) for _ in range(4)]
    prog.pages = pages

    # every program has these, at random places in the body
    chosen = [rng.choice(kinds) for _ in range(args.segments)]
    prog.conflict = ConflictSet(prog)
    required = ([seg_trap, deep_recursion, seg_indirect, seg_loop, seg_loop, seg_patch,
                 seg_conflict_loop]
                + [window_straddler] * 2 + [seg_fence_i] * args.fence_i)
    if args.vm:
        sizes = ["2m", "1g"] + (["512g"] if args.vm == "sv48" else [])
        required += ([lambda p, f, i, size=size: seg_vm_alias(p, f, i, size) for size in sizes]
                     + [seg_vm_switch, seg_vm_remap, seg_vm_user, seg_vm_many]
                     + [lambda p, f, i, kind=kind: seg_vm_fault(p, f, i, kind) for kind in range(4)])
    if len(required) > args.segments:
        parser.error(f"--segments must be at least {len(required)}")
    for index, seg in zip(rng.sample(range(args.segments), len(required)), required):
        chosen[index] = seg
    page_at = dict(zip(rng.sample(range(args.segments), len(pages)), pages))
    for index, seg in enumerate(chosen):
        if rng.random() < 0.3:
            # entry of the next segment at any parcel of a window
            prog.align(32)
            prog.pad(2 * rng.randrange(16))
        if index in page_at:
            emit_call(prog, page_at[index].name)
            runs.append(page_at[index].run)
        runs.append(seg(prog, functions, False))

    prog.i32("addi s10, s10, 1")
    prog.i32("addi s1, s1, -1")
    prog.i32("beqz s1, outer_done")
    prog.i32("j outer")
    prog.here("outer_done")

    for iteration in range(args.iterations):
        state.iteration = iteration
        for step in runs:
            step(state)

    # a path that the generator did not follow stores 3 to tohost, so Spike fails
    prog.i32(f"li t1, {state.signature}")
    prog.i32("bne s7, t1, signature_wrong")
    for index, reg in enumerate(["s0", "s1", "s2", "s3", "s4", "s5"]):
        prog.i32(f"ld {reg}, {8 * index}(sp)")
    prog.i32("ld ra, 56(sp)")
    prog.i32("addi sp, sp, 64")
    prog.i32("ret")
    prog.here("signature_wrong")
    prog.i32("li t0, 3")
    prog.i32("la t1, tohost")
    prog.i32("sd t0, 0(t1)")
    prog.i32("j signature_wrong")

    for body in functions:
        body(prog)
    for page in pages:
        page.write(prog)
    prog.conflict.write(prog)
    if args.vm:
        prog.switch.write(prog)
        prog.remap.write(prog)
        prog.faults.write(prog)
        prog.many.write(prog)
        vm_user_write(prog)
        vm_trap(prog)

    prog.i32_mode()
    prog.put("  .data")
    prog.put("  .balign 64")
    prog.put("scratch:")
    prog.put("  .fill 64, 8, 0")
    prog.lines += prog.data
    if args.vm:
        vm_data(prog)
    print("\n".join(prog.lines))


if __name__ == "__main__":
    main()
