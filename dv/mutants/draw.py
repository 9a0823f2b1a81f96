#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and append them to mutants.tsv.

Lines are drawn with shuf from a fixed seed, half from control logic and
half from data logic (a pool too small for its half leaves the rest to the
other), and each gets the first operator of the fixed list
that applies to it. Rows already in the table are kept and never redrawn.
With --functions the lines come from the bodies of the package's functions
instead of the units' module bodies.
"""
import argparse
import pathlib
import re
import subprocess

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("bitand-to-bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor-to-bitand", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
]

# Data logic moves or computes payload (line data, addresses, entries,
# check bits, strobes, log fields); every other line is control logic.
# Names are split at underscores and dots, so a flag such as ctl.rdata is
# not taken for data.
PAYLOAD = {"data", "wdata", "addr", "entry", "entries", "cw", "strb", "syn", "syndrome",
           "info", "word", "tag", "dword", "result", "sharers", "owner", "blk", "operand"}


def is_data(code):
    return bool(PAYLOAD & set(re.split(r"[^A-Za-z0-9]+|_", code.lower())))


HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n"
          "# the RTL, never to the product, to show that its test catches it.\n"
          "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")


def candidate_lines(path):
    """Yield (line number, text) of RTL statements outside assertions."""
    in_assert = False
    in_body = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith(");") or stripped.startswith(") ;"):
            in_body = True
            continue
        if "`ifndef SYNTHESIS" in stripped:
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not in_body or not stripped or stripped.startswith("//"):
            continue
        if "assert" in stripped or "localparam" in stripped or "parameter" in stripped:
            continue
        code = stripped.split("//")[0]
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            yield number, code


def function_lines(path):
    """Yield (function name, line number, text) of statements in function bodies."""
    name = None
    in_body = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        header = re.match(r"function\s+automatic\s+.*?(\w+)\s*\(", stripped)
        if header:
            name = header.group(1)
            in_body = stripped.endswith(");")
            continue
        if name and not in_body:
            in_body = stripped.endswith(");")
            continue
        if stripped.startswith("endfunction"):
            name = None
            in_body = False
            continue
        if not name or not stripped or stripped.startswith("//"):
            continue
        code = stripped.split("//")[0]
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            yield name, number, code


def changed_lines(path, rev):
    """Line numbers of path that git diff shows as added since rev."""
    out = subprocess.run(["git", "diff", "-U0", rev, "--", str(path)],
                         capture_output=True, text=True, check=True).stdout
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def apply_operator(code):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1)
    return None, None


def shuf(items, count, seed):
    """Pick count items with coreutils shuf from a fixed random source."""
    if count <= 0 or not items:
        return []
    source = pathlib.Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 100003).to_bytes(8, "little") * 4096)
    text = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", str(source)],
                         input=text, capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", nargs="+", default=[],
                        help="unit=test pairs, e.g. pvh_tt=unit_tt")
    parser.add_argument("--functions", nargs="+", default=[],
                        help="function=test pairs: draw from the bodies of these functions "
                             "of --package instead of from the units, e.g. "
                             "group_ack_count=unit_proto. A function with a candidate line "
                             "that is not named stops the draw, so that none is left out "
                             "unseen.")
    parser.add_argument("--package", default="rtl/pvh_pkg.sv")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    parser.add_argument("--match", metavar="REGEX",
                        help="draw only from lines whose code, with its comment removed, "
                             "matches this expression in any case. The stashing draw takes "
                             "--since da8b20e --match stash: lines added since the tree "
                             "that stashing was built on whose own text names stash")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = [r for r in table.read_text().splitlines() if r and not r.startswith("#")][1:] \
        if table.exists() else []
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows}

    if bool(args.units) == bool(args.functions):
        parser.error("give either --units or --functions")
    pools = {"control": [], "data": []}

    def keep(path, number, code, changed):
        if (str(path), str(number)) in taken:
            return False
        if changed is not None and number not in changed:
            return False
        return not args.match or re.search(args.match, code, re.IGNORECASE)

    tests = dict(pair.split("=") for pair in args.units)
    for unit in tests:
        for path in sorted(pathlib.Path("rtl").glob(f"{unit}*.sv")):
            changed = changed_lines(path, args.since) if args.since else None
            for number, code in candidate_lines(path):
                if keep(path, number, code, changed):
                    kind = "data" if is_data(code) else "control"
                    pools[kind].append(f"{unit}\t{path}\t{number}\t{code}\t{tests[unit]}")

    if args.functions:
        function_tests = dict(pair.split("=") for pair in args.functions)
        path = pathlib.Path(args.package)
        changed = changed_lines(path, args.since) if args.since else None
        unnamed = set()
        for name, number, code in function_lines(path):
            if name not in function_tests:
                unnamed.add(name)
            elif keep(path, number, code, changed):
                kind = "data" if is_data(code) else "control"
                pools[kind].append(f"{path.stem}\t{path}\t{number}\t{code}\t{function_tests[name]}")
        if unnamed:
            parser.error(f"no test named for {', '.join(sorted(unnamed))}")

    drawn = []
    counts = {"control": args.count // 2, "data": args.count - args.count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        short = counts[kind] - len(pools[kind])
        if short > 0:
            counts[kind] -= short
            counts[other] += short
    drawn += [("control", item) for item in shuf(pools["control"], counts["control"], args.seed)]
    drawn += [("data", item) for item in shuf(pools["data"], counts["data"], args.seed + 1)]

    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1
    with table.open("a" if rows else "w") as out:
        if not rows:
            out.write(HEADER)
        for kind, item in drawn:
            unit, path, number, code, test = item.split("\t")
            name, new = apply_operator(code)
            out.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{name}\t"
                      f"{code}\t{new}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
