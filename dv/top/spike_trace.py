#!/usr/bin/env python3
"""Turn a Spike -l --log-commits log into the testbench trace.

One line per instruction that left program order, all fields in hex:
pc raw next_pc trap tval store_addr store_bytes store_data rs1_value rs2_value
trap is 0 for a committed instruction, 1 for an instruction that raised an
exception and 2 for a fetch access fault (raw is then 0). The trace ends with
the store to tohost.
"""

import argparse
import re
import sys

BOOT_END = 0x80000000

FETCH_LINE = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
COMMIT_LINE = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
TRAP_LINE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")
TVAL_LINE = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")
SYMBOL_LINE = re.compile(r"^core\s+\d+: >>>>")
INT_REG = re.compile(r"^x(\d+)$")

FETCH_FAULTS = ("trap_instruction_access_fault",)
INSTRUCTION_TRAPS = ("trap_illegal_instruction", "trap_breakpoint", "trap_machine_ecall",
                     "trap_supervisor_ecall", "trap_user_ecall")


def fail(message):
    print(f"spike_trace: {message}", file=sys.stderr)
    sys.exit(1)


def length_of(raw):
    return 4 if raw & 3 == 3 else 2


def parse(log_path, tohost):
    regs = [0] * 32
    records = []
    pending_trap = None
    last_fetch = None

    def set_next(pc):
        if records and records[-1][2] is None:
            records[-1][2] = pc

    def close_trap(next_pc):
        nonlocal pending_trap
        kind, pc, raw, tval = pending_trap
        records.append([pc, raw, next_pc, kind, tval, 0, 0, 0, 0, 0])
        pending_trap = None

    with open(log_path) as log:
        for line in log:
            line = line.rstrip("\n")
            if SYMBOL_LINE.match(line):
                continue

            match = TRAP_LINE.match(line)
            if match:
                name, epc = match.group(1), int(match.group(2), 16)
                if epc < BOOT_END:
                    continue
                set_next(epc)
                if name in FETCH_FAULTS:
                    pending_trap = [2, epc, 0, epc]
                elif name in INSTRUCTION_TRAPS:
                    if last_fetch is None or last_fetch[0] != epc:
                        fail(f"no fetch line for the trap at {epc:#x}")
                    pending_trap = [1, epc, last_fetch[1], epc]
                else:
                    fail(f"unexpected trap {name} at {epc:#x}")
                continue

            match = TVAL_LINE.match(line)
            if match:
                if pending_trap is not None:
                    pending_trap[3] = int(match.group(1), 16)
                continue

            match = COMMIT_LINE.match(line)
            if match:
                pc, raw = int(match.group(1), 16), int(match.group(2), 16)
                if pc < BOOT_END:
                    continue
                if pending_trap is not None:
                    close_trap(pc)
                set_next(pc)
                rs1_value = regs[(raw >> 15) & 31]
                rs2_value = regs[(raw >> 20) & 31]
                tokens = match.group(3).split()
                store = (0, 0, 0)
                index = 0
                while index < len(tokens):
                    if tokens[index] == "mem":
                        addr = int(tokens[index + 1], 16)
                        value = tokens[index + 2] if index + 2 < len(tokens) else ""
                        if value.startswith("0x"):
                            store = (addr, (len(value) - 2) // 2, int(value, 16))
                            index += 3
                        else:
                            index += 2
                        continue
                    if index + 1 >= len(tokens) or not tokens[index + 1].startswith("0x"):
                        fail(f"unparsed commit line: {line}")
                    reg = INT_REG.match(tokens[index])
                    if reg and int(reg.group(1)) != 0:
                        regs[int(reg.group(1))] = int(tokens[index + 1], 16)
                    index += 2
                records.append([pc, raw, None, 0, 0, store[0], store[1], store[2], rs1_value,
                                rs2_value])
                if store[1] and store[0] == tohost:
                    records[-1][2] = pc + length_of(raw)
                    return records
                continue

            match = FETCH_LINE.match(line)
            if match:
                pc, raw = int(match.group(1), 16), int(match.group(2), 16)
                if pc < BOOT_END:
                    continue
                if pending_trap is not None:
                    close_trap(pc)
                set_next(pc)
                last_fetch = (pc, raw if raw & 3 == 3 else raw & 0xFFFF)

    fail("the log ends before the store to tohost")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("trace")
    parser.add_argument("--tohost", required=True, type=lambda text: int(text, 16))
    args = parser.parse_args()

    records = parse(args.log, args.tohost)
    with open(args.trace, "w") as out:
        for record in records:
            out.write(" ".join(f"{field:x}" for field in record) + "\n")
    print(f"spike_trace: {len(records)} instructions")


if __name__ == "__main__":
    main()
