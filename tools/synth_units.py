#!/usr/bin/env python3
"""Per-unit digest of one synthesis run: registers and worst setup paths.

Combinational cells of a flattened netlist carry no unit name, so only
registers (and macros) are counted by unit.
"""
import collections
import re
import sys

out_dir = sys.argv[1]
top = sys.argv[2]
pairs = int(sys.argv[3]) if len(sys.argv) > 3 else 5


def unit_of(name):
    return name.split('.')[0] if '.' in name else 'ports'


def register_of(pin):
    name = re.sub(r'\$_\w+', '', pin)
    name = re.sub(r'/\w+$', '', name)
    return re.sub(r'\[\d+\]', '[]', name)


# Registers and macros by the unit that holds them
cells = 0
regs = collections.Counter()
inst = re.compile(r'^\s+(\w+)\s+(\\\S+|\w+)\s+\(')
with open(f'{out_dir}/{top}.v') as netlist:
    for line in netlist:
        match = inst.match(line)
        if not match or match.group(1) == 'module':
            continue
        cells += 1
        if match.group(1).startswith(('DFF', 'fake')):
            regs[unit_of(match.group(2).lstrip('\\'))] += 1

# Endpoints, one line each, worst first
ends = collections.defaultdict(list)
row = re.compile(r'Endpoint (\S+), slack (\S+), from (\S+)')
with open(f'{out_dir}/endpoints.rpt') as report:
    for line in report:
        match = row.match(line)
        if not match:
            continue
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        ends[unit_of(end)].append((slack, register_of(start), register_of(end)))
if not ends:
    sys.exit(f'{out_dir}/endpoints.rpt has no endpoint lines')

print(f'cells: {cells}')
print(f"{'unit':<12} {'registers':>9} {'worst ps':>9} {'failing':>8}")
order = sorted(set(regs) | set(ends), key=lambda u: min([s for s, _, _ in ends[u]] or [1e9]))
for unit in order:
    slacks = [s for s, _, _ in ends[unit]]
    worst = f'{min(slacks):.0f}' if slacks else '-'
    failing = sum(1 for s in slacks if s < 0)
    print(f'{unit:<12} {regs[unit]:>9} {worst:>9} {failing:>8}')

print()
for unit in order:
    shown = set()
    for slack, start, end in sorted(ends[unit]):
        if slack >= 0 or len(shown) >= pairs:
            break
        if (start, end) in shown:
            continue
        shown.add((start, end))
        print(f'{slack:8.0f}  {start}  ->  {end}')
