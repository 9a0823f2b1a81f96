#!/usr/bin/env python3
"""Line and branch coverage per RTL file from a merged Verilator coverage file."""
import argparse
import collections
import os
import sys


def read_points(path):
    with open(path) as data:
        for text in data:
            if text.startswith("C '"):
                key, count = text[3:].rstrip().rsplit("' ", 1)
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
                yield fields, int(count)


def point_lines(fields):
    lines = {int(fields["l"])}
    for part in filter(None, fields.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(path):
    waivers = []
    for number, text in enumerate(open(path) if os.path.exists(path) else [], 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where, _, reason = text.partition(" ")
        name, _, span = where.rpartition(":")
        first, _, last = span.partition("-")
        if not name or not first.isdigit() or not reason.strip():
            sys.exit(f"{path}:{number}: expected file:first-last and a reason")
        waivers.append([name, int(first), int(last or first), 0, 0])
    return waivers


def unit_of(name, stems):
    # pvh_dcache_tags.sv belongs to pvh_dcache when pvh_dcache.sv exists
    stem = os.path.splitext(os.path.basename(name))[0]
    owners = [other for other in stems if stem.startswith(other + "_")]
    return min(owners, key=len) if owners else stem


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data")
    parser.add_argument("--files", required=True, help="RTL file list that sets the scope")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    scope = [t.strip() for t in open(args.files) if t.strip().endswith(".sv")]
    waivers = read_waivers(args.waivers)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(collections.Counter)
    covers = collections.Counter()

    # Points of every instance and build of a file add up by source position
    for fields, count in read_points(args.data):
        kind, name = fields.get("t"), fields.get("f")
        # Ignore and illegal bins are not goals
        if kind in ("user", "covergroup") and "bin_type" not in fields:
            covers[(name, fields.get("l"), fields.get("h"))] += count
        if name not in scope or kind not in ("line", "branch"):
            continue
        for line in point_lines(fields):
            waived = [w for w in waivers if w[0] == name and w[1] <= line <= w[2]]
            for waiver in waived:
                waiver[3] += 1
                waiver[4] += count
            if not waived:
                lines[name][line] = lines[name].get(line, 0) + count
        if kind == "branch" and not any(w[0] == name and w[1] <= int(fields["l"]) <= w[2] for w in waivers):
            branches[name][(fields["l"], fields["n"], fields["o"])] += count

    stems = [os.path.splitext(os.path.basename(name))[0] for name in scope]
    rows = collections.OrderedDict((name, [0, 0, 0, 0]) for name in scope)
    units = collections.OrderedDict()
    for name in scope:
        row = rows[name]
        row[0] = sum(1 for c in lines[name].values() if c)
        row[1] = len(lines[name])
        row[2] = sum(1 for c in branches[name].values() if c)
        row[3] = len(branches[name])
        unit = units.setdefault(unit_of(name, stems), [0, 0, 0, 0])
        for index in range(4):
            unit[index] += row[index]

    def table(title, entries):
        print(f"{title:<36} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6}")
        for label, (lhit, ltot, bhit, btot) in entries.items():
            line_text = f"{percent(lhit, ltot):6.1f}" if ltot else "     -"
            branch_text = f"{percent(bhit, btot):6.1f}" if btot else "     -"
            print(f"{label:<36} {lhit:>5}/{ltot:<5} {line_text} {bhit:>5}/{btot:<5} {branch_text}")
        print()

    table("file", rows)
    table("unit", units)
    total = [sum(row[index] for row in rows.values()) for index in range(4)]
    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"total lines {total[0]}/{total[1]}, branches {total[2]}/{total[3]}, "
          f"{sum(1 for w in waivers if w[3])} waivers applied")
    print(f"METRIC coverage_line={line_pct:.1f}")
    print(f"METRIC coverage_branch={branch_pct:.1f}")

    # Cover properties and covergroup bins, from every file
    hit = sum(1 for c in covers.values() if c)
    print(f"METRIC cover_points={hit}/{len(covers)}")
    if not covers:
        print("no cover points in the coverage data, so the test plan's are not measured")
    for (name, line, hier), count in sorted(covers.items()):
        if not count:
            print(f"cover point not hit: {hier} ({name}:{line})")

    # Waived code is unreachable by design, so a hit or a stale range fails
    ok = line_pct >= args.min and branch_pct >= args.min and bool(covers) and hit == len(covers)
    for name, first, last, used, count in waivers:
        if not used:
            print(f"waiver {name}:{first}-{last} matches no coverage point")
            ok = False
        elif count:
            print(f"waiver {name}:{first}-{last} covers code that ran {count} times")
            ok = False
    if not ok:
        print(f"COVERAGE FAIL (minimum {args.min:g}% lines and branches, every cover point hit)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
