#!/usr/bin/env python3
"""Write a loop whose last conditional branch copies the outcome of the branch DISTANCE back."""

import argparse
import random

DISTANCE = 40
WINDOW_LOOP = 0x80004000
WINDOW_SLOTS = 6
XORSHIFT_WINDOW = DISTANCE - 4
COUNT_WINDOW = DISTANCE - 10


def sixteen_byte_sites(args, rng):
    out = ["  .text", "  .globl main", "main:",
           f"  li s1, {args.iterations}", f"  li s2, {rng.randrange(1, 1 << 30)}",
           "  li s3, 6364136223846793005", "  li s4, 1442695040888963407", "loop:",
           "  mul s2, s2, s3", "  add s2, s2, s4", "  srli t1, s2, 16",
           # source branch, its outcome kept in s6
           "  andi s6, t1, 1", "  srli t1, t1, 1", "  beqz s6, source_skip", "  addi a0, a0, 1",
           "source_skip:"]

    # every branch site is 16 bytes, so a 32-byte block never holds more than two branches
    for index in range(1, DISTANCE):
        if args.variant == "random":
            out += ["  andi t0, t1, 1", "  srli t1, t1, 1", f"  beqz t0, skip{index}"]
        else:
            taken = rng.randrange(2)
            out += ["  addi t2, t2, 1", "  addi t3, t3, 1",
                    f"  {'beqz' if taken else 'bnez'} zero, skip{index}"]
        out += ["  addi a1, a1, 1", f"skip{index}:"]

    # the loop branch stays out of any 32-byte block that holds the last two sites
    out += ["  .globl copy_branch", "copy_branch:", "  beqz s6, copy_skip", "  addi a2, a2, 1",
            "copy_skip:", "  addi s1, s1, -1", "  nop", "  nop", "  bnez s1, loop", "  ret"]
    return out


def window_sites(args, rng):
    # Every 32-byte window of the loop starts with a branch that skips one instruction, and its
    # other six slots are ALU instructions that draw the next outcome from a xorshift state.
    slots = [[] for _ in range(DISTANCE + 1)]
    for index in range(DISTANCE):
        slots[index] += ["  andi t0, t1, 1", "  srli t1, t1, 1"]
    slots[COUNT_WINDOW] += ["  addi s1, s1, -1", "  seqz t2, s1", "  neg t2, t2",
                            "  and t2, t2, s9"]
    slots[COUNT_WINDOW + 1] += ["  add s7, s8, t2"]
    for shift, window in ((13, 0), (-7, 1), (17, 2)):
        op = "slli" if shift > 0 else "srli"
        slots[XORSHIFT_WINDOW + window] += [f"  {op} t3, s2, {abs(shift)}", "  xor s2, s2, t3"]
    slots[DISTANCE] += ["  mv t1, s2", "  andi t0, t1, 1", "  srli t1, t1, 1", "  mv s6, t0"]

    out = ["  .text", "  .balign 16384", "loop:"]
    for index in range(DISTANCE + 1):
        condition = "s6" if index == DISTANCE else "t0"
        if index == DISTANCE:
            out += ["  .globl copy_branch", "copy_branch:"]
        out += [f"  beqz {condition}, skip{index}", "  addi a1, a1, 1", f"skip{index}:"]
        fill = slots[index] + ["  addi a3, a3, 1"] * (WINDOW_SLOTS - len(slots[index]))
        assert len(fill) == WINDOW_SLOTS
        out += fill

    # an indirect jump closes the loop, so that no conditional branch is added to it, and takes
    # the exit after the last iteration
    out += ["  jalr zero, 0(s7)", "  .balign 32", "  .globl main", "main:",
            f"  li s1, {args.iterations}", f"  li s2, {rng.randrange(1, 1 << 62)}",
            "  la s8, loop", "  la t2, exit", "  sub s9, t2, s8", "  mv s7, s8", "  mv t1, s2",
            "  andi t0, t1, 1", "  srli t1, t1, 1", "  mv s6, t0", "  j loop", "exit:", "  ret"]
    return out


def jal_loop(rng, site_bytes):
    # Branch k tests the sign of t0, which holds bit k of t1 shifted to bit 63, and branch 40
    # tests s6, which holds bit 0. The xorshift state s2 steps in the last free slots before the
    # last site, where t1 takes the new state. A JAL closes the loop, which never ends: Spike
    # stops it.
    slots = site_bytes // 4 - 2
    fills = [[] for _ in range(DISTANCE + 1)]
    for index in range(DISTANCE - 1):
        fills[index].append(f"  slli t0, t1, {63 - index - 1}")
    fills[0].append("  slli s6, t1, 63")
    fills[DISTANCE] += ["  mv t1, s2", "  slli t0, t1, 63"]
    free = [index for index in range(1, DISTANCE) for _ in range(slots - len(fills[index]))]
    steps = [line for shift in (13, -7, 17) for line in (
        f"  {'slli' if shift > 0 else 'srli'} t3, s2, {abs(shift)}", "  xor s2, s2, t3")]
    for index, line in zip(free[-len(steps):], steps):
        fills[index].append(line)

    out = ["  .text", "  .balign 16384", "loop:"]
    for index in range(DISTANCE + 1):
        if index == DISTANCE:
            out += ["  .globl copy_branch", "copy_branch:"]
        out += [f"  bltz {'s6' if index == DISTANCE else 't0'}, skip{index}", "  addi a1, a1, 1",
                f"skip{index}:"]
        assert len(fills[index]) <= slots
        out += fills[index] + ["  addi a3, a3, 1"] * (slots - len(fills[index]))
    out += ["  j loop", "  .balign 32", "  .globl main", "main:",
            f"  li s2, {rng.randrange(1, 1 << 62)}", "  mv t1, s2", "  slli t0, t1, 63", "  j loop"]
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--iterations", type=int, default=1500)
    parser.add_argument("--variant", choices=["random", "fixed", "window", "sites_jal", "window_jal"], default="random")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    out = ["  .option norelax", "  .option norvc"]
    if args.variant == "window":
        out += window_sites(args, rng)
    elif args.variant == "window_jal":
        out += jal_loop(rng, 32)
    elif args.variant == "sites_jal":
        out += jal_loop(rng, 16)
    else:
        out += sixteen_byte_sites(args, rng)
    print("\n".join(out))


if __name__ == "__main__":
    main()
