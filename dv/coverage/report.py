#!/usr/bin/env python3
"""Line and branch figures per RTL file from merged Verilator coverage data."""

import argparse
import pathlib
import re
import sys

LIMIT = 90.0
FIELD = re.compile("\x01([a-zA-Z]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def span(text):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    excluded = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            fail(f"{path}:{number}: needs a file, lines and a reason")
        name, lines, _ = fields
        if lines == "all":
            excluded[name] = None
        elif re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", lines):
            if name in excluded and excluded[name] is None:
                continue
            excluded.setdefault(name, set()).update(span(lines))
        else:
            fail(f"{path}:{number}: cannot read lines '{lines}'")
    return excluded


def read_points(path):
    # points of all instances and tests at one source position are merged
    points = {}
    with open(path, encoding="latin-1") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage data file")
        for number, text in enumerate(data, 2):
            match = POINT.match(text.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: cannot parse")
            fields = dict(FIELD.findall(match.group(1)))
            for key in ("f", "l", "n", "t", "o"):
                if key not in fields:
                    fail(f"{path}:{number}: no field {key}")
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
            lines = span(fields["S"]) if "S" in fields else {int(fields["l"])}
            count, old_lines = points.get(key, (0, set()))
            points[key] = (count + int(match.group(2)), old_lines | lines)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, type=pathlib.Path)
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--logs", required=True, type=pathlib.Path)
    parser.add_argument("--rtl", required=True, type=pathlib.Path)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    for path in (args.data, args.exclusions):
        if not path.is_file():
            fail(f"{path} not found")
    excluded = read_exclusions(args.exclusions)
    points = read_points(args.data)
    rtl_files = sorted(str(p) for p in args.rtl.rglob("*.sv"))
    for name in excluded:
        if name not in rtl_files:
            fail(f"excluded file {name} is not in {args.rtl}")

    # a line is reached when a block or branch arm that spans it ran
    per_file = {name: {"lines": {}, "branches": {}} for name in rtl_files}
    dropped = 0
    for (name, line, column, kind, comment), (count, lines) in points.items():
        if name not in per_file:
            continue
        skip = excluded.get(name, set())
        if skip is None or line in skip:
            dropped += 1
            continue
        if kind not in ("line", "branch"):
            continue
        for number in lines - skip:
            per_file[name]["lines"][number] = per_file[name]["lines"].get(number, 0) + count
        if kind == "branch":
            per_file[name]["branches"][(line, column, comment)] = count

    status = 0
    total = {"lines": [0, 0], "branches": [0, 0]}
    rows = []
    for name in rtl_files:
        if name in excluded and excluded[name] is None:
            print(f"EXCLUDED {name}")
            continue
        figures = per_file[name]
        if not figures["lines"] and not figures["branches"]:
            print(f"FAIL {name} has no coverage points and no exclusion")
            status = 1
            continue
        result = []
        for kind in ("lines", "branches"):
            hit = sum(1 for count in figures[kind].values() if count > 0)
            size = len(figures[kind])
            total[kind][0] += hit
            total[kind][1] += size
            result.append((hit, size))
        rows.append((name, result))

    for name, result in sorted(rows, key=lambda row: percent(*row[1][0])):
        for kind, (hit, size) in zip(("lines", "branches"), result):
            print(f"FIGURE coverage_{kind} {name} {percent(hit, size):.1f} ({hit}/{size})")
        missed = sorted(n for n, c in per_file[name]["lines"].items() if c == 0)
        if missed:
            print(f"  lines not reached: {compress(missed)}")
        arms = sorted(f"{line}:{comment}" for (line, _, comment), count
                      in per_file[name]["branches"].items() if count == 0)
        if arms:
            print(f"  branches not reached: {' '.join(arms)}")
    print(f"points on excluded lines: {dropped}")

    for kind in ("lines", "branches"):
        hit, size = total[kind]
        print(f"FIGURE coverage_{kind}_total {percent(hit, size):.1f} {LIMIT:.1f} ({hit}/{size})")
        if size == 0 or percent(hit, size) < LIMIT:
            print(f"FAIL {kind} coverage below {LIMIT:.0f}%")
            status = 1

    # cover points of the test plan, from the COVER lines of each passing test
    for test in args.tests:
        log = args.logs / f"test-{test}.log"
        result = args.logs / f"test-{test}.log.result"
        if not result.is_file() or not result.read_text().startswith("ok"):
            print(f"COVER test-{test} not counted, the test did not pass")
            continue
        for text in log.read_text(errors="replace").splitlines():
            match = re.match(r"^COVER (\S+) (\d+) (\d+)$", text)
            if match and int(match.group(3)) > 0:
                knob, count, wanted = match.group(1), int(match.group(2)), int(match.group(3))
                verdict = "reached" if count >= wanted else "missed"
                print(f"COVER test-{test} {knob} {count} of {wanted} {verdict}")
                if count < wanted:
                    status = 1

    if status == 0:
        print("PASS coverage")
    return status


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and ranges[-1][1] == number - 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    sys.exit(main())
