#!/usr/bin/env python3
"""Write a call and return program for the return-address stack tests.

nested     a chain of functions up to 32 return addresses deep, each calling two
           leaves around its callee, entered at several depths
overrides  sites that call leaves from many places with a taken jump over a call
           after each, more blocks than the L0 BTB holds
predecode  calls that run once, so each one misses the BTB and is redirected at
           predecode, followed by leaves whose returns are warm
"""

import argparse

CHAIN_DEPTH = 30
ENTRIES = [30, 17, 5, 24, 1, 29, 12, 30]
OVERRIDE_SITES = 48
COLD_SITES = 160

# leaves and the link register each one returns through
LEAVES = {"leaf_ra": "ra", "leaf_ra32": "ra", "leaf_t0": "t0", "leaf_t0_32": "t0"}
RA_CALLS = ["jal", "far", "ind", "cjalr"]
T0_CALLS = ["jal_t0", "ind_t0"]

label_count = 0


def fresh():
    global label_count
    label_count += 1
    return f".Lg{label_count}"


def call(form, target):
    """A call in one of the link-register forms, as a list of lines."""
    if form == "jal":
        return [f"  jal ra, {target}"]
    if form == "jal_t0":
        return [f"  jal t0, {target}"]
    if form == "far":
        label = fresh()
        return [f"{label}:", f"  auipc ra, %pcrel_hi({target})", f"  jalr ra, %pcrel_lo({label})(ra)"]
    if form == "ind":
        return [f"  la a5, {target}", "  .option push", "  .option norvc", "  jalr ra, 0(a5)",
                "  .option pop"]
    if form == "ind_t0":
        return [f"  la a5, {target}", "  .option push", "  .option norvc", "  jalr t0, 0(a5)",
                "  .option pop"]
    if form == "cjalr":
        return [f"  la a5, {target}", "  c.jalr a5"]
    raise ValueError(form)


def leaf_call(index):
    """Alternate between ra and t0 linked leaves and every call form."""
    if index % 3 == 2:
        form = T0_CALLS[index % len(T0_CALLS)]
        target = "leaf_t0" if index % 2 else "leaf_t0_32"
    else:
        form = RA_CALLS[index % len(RA_CALLS)]
        target = "leaf_ra" if index % 2 else "leaf_ra32"
    return call(form, target)


def leaves():
    # one window each, so the four leaf blocks never compete for one L1 BTB set
    return ["  .balign 32", "leaf_ra:", "  addi a0, a0, 1", "  c.jr ra",
            "  .balign 32", "leaf_ra32:", "  addi a0, a0, 3", "  .option push", "  .option norvc",
            "  jalr zero, 0(ra)", "  .option pop",
            "  .balign 32", "leaf_t0:", "  addi a1, a1, 1", "  c.jr t0",
            "  .balign 32", "leaf_t0_32:", "  addi a1, a1, 3", "  .option push",
            "  .option norvc", "  jalr zero, 0(t0)", "  .option pop"]


def frame_in():
    return ["  addi sp, sp, -16", "  sd ra, 8(sp)"]


def frame_out(index):
    lines = ["  ld ra, 8(sp)", "  addi sp, sp, 16"]
    if index % 2:
        return lines + ["  c.jr ra"]
    return lines + ["  .option push", "  .option norvc", "  jalr zero, 0(ra)", "  .option pop"]


def main_loops(body, warm_passes, passes):
    """Run the body in a warm-up loop and again after the ras_warm label.

    Main comes last and leaves through finish, so no wrong path falls through its end
    into a function and pushes there after popping two frames.
    """
    out = ["  .globl main", "main:"] + frame_in()
    out += [f"  li s1, {warm_passes}", "warm_loop:"] + body() + ["  addi s1, s1, -1",
                                                                  "  bnez s1, warm_loop"]
    out += ["  .globl ras_warm", "ras_warm:", f"  li s1, {passes}", "measure_loop:"] + body()
    out += ["  addi s1, s1, -1", "  bnez s1, measure_loop"]
    return out


def nested():
    def body():
        lines = []
        for index, depth in enumerate(ENTRIES):
            lines += call(RA_CALLS[index % len(RA_CALLS)], f"chain_{depth}")
        return lines

    # main is one return address deep, so chain_30 and a leaf make 32
    out = []
    for level in range(1, CHAIN_DEPTH + 1):
        out += [f"chain_{level}:"] + frame_in() + leaf_call(2 * level)
        if level > 1:
            out += call(RA_CALLS[level % len(RA_CALLS)], f"chain_{level - 1}")
        out += leaf_call(2 * level + 1) + frame_out(level)
    return out + leaves() + main_loops(body, 3, 6) + ["  j finish"]


def overrides():
    # a taken jump over a call after every leaf call
    out = ["sites:"] + frame_in()
    for index in range(OVERRIDE_SITES):
        skip = fresh()
        out += leaf_call(index) + [f"  j {skip}", "  jal ra, never", f"{skip}:",
                                   f"  addi a2, a2, {index % 7 + 1}"]
    out += frame_out(1) + ["never:", "  unimp"] + leaves()
    return out + main_loops(lambda: ["  call sites"], 3, 8) + ["  j finish"]


def predecode():
    # the warm-up loop runs the leaves only, the cold sites run once after the label
    def body():
        lines = []
        for index in range(8):
            lines += leaf_call(index)
        return lines

    out = []
    for index in range(COLD_SITES):
        out += [f"cold_{index}:"] + frame_in()
        out += call("jal", "leaf_ra" if index % 2 else "leaf_ra32")
        out += call("jal_t0", "leaf_t0" if index % 2 else "leaf_t0_32")
        out += frame_out(index)
    out += leaves() + main_loops(body, 2, 1)
    for index in range(COLD_SITES):
        out += [f"  jal ra, cold_{index}"]
    return out + ["  j finish"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--variant", choices=["nested", "overrides", "predecode"], required=True)
    args = parser.parse_args()
    program = {"nested": nested, "overrides": overrides, "predecode": predecode}[args.variant]()
    print("\n".join(["  .option norelax", "  .text"] + program))


if __name__ == "__main__":
    main()
