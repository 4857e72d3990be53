import collections
import re
import sys

# The kept modules of the hierarchical top are named <module>$<instance path>,
# so each module's own cells and area go to the unit that its path names.
cells = collections.Counter()
area = collections.Counter()
module = None
with open(sys.argv[1]) as handle:
    for line in handle:
        if line.startswith("=== design hierarchy"):
            break
        heading = re.match(r"^=== (\S+) ===$", line)
        count = re.match(r"^\s+(\d+)\s+\S+ cells$", line)
        total = re.match(r"^\s+Chip area for module '\\(\S+)': ([0-9.]+)$", line)
        if heading:
            module = heading.group(1)
            path = module.partition("$")[2] or module
            unit = path.split(".")[1].removeprefix("u_") if "." in path else "top"
        elif count and module:
            cells[unit] += int(count.group(1))
        elif total and module:
            area[unit] += float(total.group(2))

if len(area) < 2:
    sys.exit(f"{sys.argv[1]}: fewer than two modules, so the top was not kept hierarchical")

print(f"{'unit':<8} {'cells':>9} {'area (um2)':>11} {'share':>6}")
for unit in sorted(area, key=lambda name: (name == "top", -area[name])):
    print(f"{unit:<8} {cells[unit]:>9,} {area[unit]:>11,.0f} {100 * area[unit] / sum(area.values()):>5.1f}%")
print(f"{'total':<8} {sum(cells.values()):>9,} {sum(area.values()):>11,.0f}")
