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


def flat(text):
    return " ".join(text.split())


def code_of(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//.*", "", text)


# a reason starts with its kind, and the test of each kind returns what is wrong or None
def check_package(name, root):
    code = code_of((root / name).read_text())
    if not re.match(r"\s*package\b", code) or not re.search(r"\bendpackage\b", code):
        return "is not a package"
    if re.search(r"\bmodule\b", code):
        return "holds a module beside its package"
    return None


def check_no_procedural(name, root):
    found = re.findall(r"\b(always\w*|initial|final|function|task)\b",
                       code_of((root / name).read_text()))
    return f"holds procedural code ({', '.join(sorted(set(found)))})" if found else None


def check_synthesis_only(name, root):
    if not any(name in path.read_text() for path in root.glob("syn/**/*.f")):
        return "is in no synthesis file list"
    sources = list(root.glob("rtl/**/*.f")) + list(root.glob("dv/**/*.mk")) + [root / "Makefile"]
    users = [str(path.relative_to(root)) for path in sources if name in path.read_text()]
    return f"is compiled for simulation by {', '.join(users)}" if users else None


def check_synthesis_branch(held, reason, rest):
    if flat(held[0]) != "`ifdef SYNTHESIS" or flat(held[-1]) not in ("`else", "`endif"):
        return "are not an `ifdef SYNTHESIS branch up to its `else or `endif"
    depth = 0
    for text in held[1:-1]:
        word = flat(text).split(" ")[0]
        depth += word in ("`ifdef", "`ifndef")
        depth -= word == "`endif"
        if depth < 0 or (depth == 0 and word in ("`else", "`elsif")):
            return "run past the `ifdef SYNTHESIS branch"
    return "end inside a nested conditional" if depth else None


def check_assertion_only(held, reason, rest):
    labels = re.findall(r"\ba_\w+", reason)
    if not labels:
        return "have a reason that names no assertion"
    for label in labels:
        if not any(re.match(rf"\s*{label}\s*:", text) for text in held):
            return f"do not hold {label}"

    # what the range declares feeds nothing outside it
    for text in held:
        match = re.match(r"\s*logic\b(?:\s*\[[^]]*\])*\s*([\w\s,]+);", code_of(text))
        for signal in match.group(1).split(",") if match else []:
            if re.search(rf"\b{signal.strip()}\b", code_of(rest)):
                return f"declare {signal.strip()}, which is also used outside them"
    return None


WHOLE_FILE = {
    "package": check_package,
    "no procedural code": check_no_procedural,
    "synthesis only": check_synthesis_only,
}
RANGE = {
    "assertion only": check_assertion_only,
    "synthesis branch": check_synthesis_branch,
}


def kind_of(reason, kinds):
    return next((kinds[kind] for kind in kinds if reason.startswith(kind)), None)


def resolve(lines, first, last):
    """first and last line numbers of the range, or what is wrong"""
    starts = [n for n, text in enumerate(lines, 1) if flat(text) == first]
    if not starts:
        return f"'{first}' not found"
    if len(starts) > 1:
        return f"'{first}' found {len(starts)} times (lines {', '.join(map(str, starts))})"
    ends = [n for n, text in enumerate(lines, 1) if n >= starts[0] and flat(text) == last]
    if not ends:
        return f"'{last}' not found from line {starts[0]} to the end of the file"
    return starts[0], ends[0]


WHOLE = re.compile(r"(\S+)\s+all\s+(\S.*)")
ANCHORED = re.compile(r'(\S+)\s+"([^"]+)"\s+"([^"]+)"\s+(\S.*)')


def read_exclusions(path, rtl, rtl_files):
    """excluded lines per file (None for a whole file), after checking every reason"""
    root = rtl.parent
    excluded = {}
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        whole, anchored = WHOLE.fullmatch(text), ANCHORED.fullmatch(text)
        if not whole and not anchored:
            problems.append(f"{where}: needs a file, all or the text of the first and last "
                            "lines in double quotes, and a reason")
            continue
        name = (whole or anchored).group(1)
        if name not in rtl_files:
            problems.append(f"{where}: {name} is not an RTL file")
            continue

        if whole:
            reason = whole.group(2)
            check = kind_of(reason, WHOLE_FILE)
            problem = (check(name, root) if check else
                       "has a reason whose kind the report cannot check for a whole file")
            if problem:
                problems.append(f"{where}: {name} {problem}")
            excluded[name] = None
            print(f"EXCLUSION {name} all {reason}")
            continue

        first, last, reason = anchored.group(2, 3, 4)
        check = kind_of(reason, RANGE)
        lines = (root / name).read_text().splitlines()
        found = resolve(lines, flat(first), flat(last))
        if isinstance(found, str):
            problems.append(f"{where}: {name} {found}")
            continue
        low, high = found
        held = lines[low - 1:high]
        problem = (check(held, reason, "\n".join(lines[:low - 1] + lines[high:])) if check else
                   "have a reason whose kind the report cannot check for a range")
        if problem:
            problems.append(f"{where}: {name} lines {low}-{high} {problem}")
        if excluded.get(name, set()) is not None:
            excluded.setdefault(name, set()).update(range(low, high + 1))
        print(f"EXCLUSION {name} {low}-{high} {reason}")

    for problem in problems:
        print(f"FAIL {problem}")
    return excluded, not problems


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
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--rtl", required=True, type=pathlib.Path)
    parser.add_argument("--check", action="store_true", help="check the exclusions only")
    parser.add_argument("--data", type=pathlib.Path)
    parser.add_argument("--logs", type=pathlib.Path)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if not args.check and not (args.data and args.logs and args.tests):
        fail("the report needs --data, --logs and the tests")
    for path in (args.exclusions,) if args.check else (args.data, args.exclusions):
        if not path.is_file():
            fail(f"{path} not found")
    rtl_files = sorted(str(p) for p in args.rtl.rglob("*.sv"))
    excluded, sound = read_exclusions(args.exclusions, args.rtl, rtl_files)
    if not sound:
        fail("exclusions do not hold what their reasons name")
    if args.check:
        print("PASS exclusions")
        return 0
    points = read_points(args.data)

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
