#!/usr/bin/env python3
"""Generate a loop of conditional branch sites that spans more than 64 KiB of code.

Each site computes one outcome bit in t0, branches on it and shifts it into s6, so s6 holds
the outcomes of the newest sites. A site takes its bit from the site 1 to 8 before it (copy),
from the pass count (periodic), or from an in-program LCG (biased or random). The label on
each branch names its kind: pred_N for copy and periodic sites, whose outcome follows from
the global history and the pass count, and other_N for the rest.
"""

import argparse
import random

SITES = 2048
MIN_BYTES = 64 * 1024 + 1024
COPY_MAX = 8

FILLERS = [
    "  addi a1, a1, 3",
    "  xor a2, a2, a1",
    "  slli a3, a1, 7",
    "  sub a4, a4, a2",
    "  add a5, a5, a3",
    "  lui t3, 0x12",
]

# periodic patterns in the pass count, as (period, pattern); none is the xor of two pass bits
PATTERNS = [(2, 0b01), (2, 0b10), (4, 0b0011), (4, 0b1100), (4, 0b0001), (4, 0b1110),
            (4, 0b0111), (4, 0b1000)]


def lcg_step(out):
    out.append("  mul s2, s2, s3")
    out.append("  add s2, s2, s4")


def site(rng, index, out):
    kind = rng.choices(["copy", "periodic", "biased", "random"], [62, 14, 14, 10])[0]
    if kind == "copy":
        distance = rng.randrange(1, COPY_MAX + 1)
        if distance > 1:
            out.append(f"  srli t0, s6, {distance - 1}")
            out.append("  andi t0, t0, 1")
        else:
            out.append("  andi t0, s6, 1")
    elif kind == "periodic":
        period, pattern = rng.choice(PATTERNS)
        out.append(f"  andi t1, s7, {period - 1}")
        out.append(f"  li t2, {pattern}")
        out.append("  srl t2, t2, t1")
        out.append("  andi t0, t2, 1")
    elif kind == "biased":
        lcg_step(out)
        out.append(f"  srli t0, s2, {rng.randrange(20, 56)}")
        out.append("  andi t0, t0, 15")
        out.append("  snez t0, t0" if rng.randrange(2) else "  seqz t0, t0")
    else:
        lcg_step(out)
        out.append(f"  srli t0, s2, {rng.randrange(20, 60)}")
        out.append("  andi t0, t0, 1")

    for _ in range(rng.randrange(1, 4)):
        out.append(rng.choice(FILLERS))

    label = "pred" if kind in ("copy", "periodic") else "other"
    out.append(f"{label}_{index}:")
    out.append(f"  {rng.choice(['bnez', 'beqz'])} t0, skip{index}")
    out.append("  addi a0, a0, 1")
    out.append(f"skip{index}:")
    out.append("  slli s6, s6, 1")
    out.append("  or s6, s6, t0")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--passes", type=int, default=16)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    out = ["  .option norelax", "  .option norvc", "  .text", "  .globl main", "main:",
           f"  li s1, {args.passes}", "  li s7, 0", f"  li s2, {rng.randrange(1, 1 << 30)}",
           "  li s3, 6364136223846793005", "  li s4, 1442695040888963407", "  li s6, 0",
           "  .balign 64", "large_lo:", "pass:"]
    body = len(out)
    for index in range(SITES):
        site(rng, index, out)
    out += ["  addi s7, s7, 1", "  addi s1, s1, -1", "  beqz s1, done", "  j pass",
            "large_hi:", "done:", "  ret"]

    # every line between the labels is one 4-byte instruction or a label
    size = 4 * sum(1 for line in out[body:-3] if not line.endswith(":"))
    if size < MIN_BYTES:
        raise SystemExit(f"loop body is {size} bytes, below {MIN_BYTES}")
    print("\n".join(out))


if __name__ == "__main__":
    main()
