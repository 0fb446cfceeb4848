#!/usr/bin/env python3
import json
import re
import sys

report = json.load(open(sys.argv[1]))
modules = report["modules"]
depth = int(sys.argv[2]) if len(sys.argv) > 2 else 1


def lookup(kind):
    for name in ("\\" + kind, kind):
        if name in modules:
            return name
    return None


def totals(name):
    cells = flops = 0
    for kind, count in modules[name]["num_cells_by_type"].items():
        child = lookup(kind)
        if child:
            sub_cells, sub_flops = totals(child)
            cells += count * sub_cells
            flops += count * sub_flops
        else:
            cells += count
            if re.match(r"sg13g2_s?df|sg13g2_dl", kind):
                flops += count
    return cells, flops


def unit_name(module):
    return re.sub(r"^\\?(ldsp_)?", "", module).split("$")[0]


# Every instance is its own module after elaboration, so instances of one
# module are summed into one row.
def rows(name, level):
    groups = {}
    for kind, count in modules[name]["num_cells_by_type"].items():
        child = lookup(kind)
        if not child:
            continue
        cells, flops = totals(child)
        row = groups.setdefault(unit_name(kind), [0, 0, 0, 0.0, 0.0, []])
        row[0] += count
        row[1] += count * cells
        row[2] += count * flops
        row[3] += count * modules[child]["area"]
        row[4] += count * modules[child]["sequential_area"]
        row[5].append(child)
    for unit, row in sorted(groups.items(), key=lambda item: -item[1][3]):
        yield level, unit, *row[:5]
        if level < depth and len(row[5]) == 1:
            yield from rows(row[5][0], level + 1)


top = lookup("ldsp_core")
total_area = modules[top]["area"]
print(f"{'unit':<26}{'inst':>5}{'cells':>10}{'flops':>9}{'area um2':>13}{'flop um2':>12}{'share':>8}")
for level, unit, count, cells, flops, area, seq in rows(top, 1):
    label = "  " * (level - 1) + unit
    print(f"{label:<26}{count:>5}{cells:>10}{flops:>9}{area:>13.0f}{seq:>12.0f}"
          f"{100 * area / total_area:>7.1f}%")
cells, flops = totals(top)
print(f"{'ldsp_core':<26}{1:>5}{cells:>10}{flops:>9}{total_area:>13.0f}"
      f"{modules[top]['sequential_area']:>12.0f}{100.0:>7.1f}%")
