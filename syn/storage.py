import collections
import json
import re
import sys

FLOP_LIMIT = 4096

netlist_path, target = sys.argv[1], int(sys.argv[2])
with open(netlist_path) as handle:
    top = json.load(handle)["modules"]["qh_top"]

netnames = set(top["netnames"])


# a flop belongs to the longest declared variable that prefixes its own name
def variable(cell_name):
    name = cell_name.removeprefix("$driver$")
    cuts = [m.start() for m in re.finditer(r"[.\[]", name)] + [len(name)]
    for cut in reversed(cuts):
        if name[:cut] in netnames:
            return name[:cut]
    return name


macros = collections.Counter()
flop_bits = collections.Counter()
memory_bits = {}
for cell_name, cell in top["cells"].items():
    kind = cell["type"]
    if kind.startswith("fake"):
        macros[kind] += 1
    elif kind == "$mem_v2" and int(cell["parameters"]["WR_PORTS"], 2) > 0:
        bits = int(cell["parameters"]["WIDTH"], 2) * int(cell["parameters"]["SIZE"], 2)
        memory_bits[cell["parameters"]["MEMID"].lstrip("\\")] = bits
    elif re.fullmatch(r"\$(a|s|al)?dff(e|sr|sre)?", kind):
        flop_bits[variable(cell_name)] += len(cell["connections"]["Q"])

print(f"{'instance or array':<44} {'count':>6} {'bits':>10}")
total = 0
for kind, count in sorted(macros.items()):
    rows, width = map(int, re.search(r"(\d+)x(\d+)$", kind).groups())
    total += count * rows * width
    print(f"{kind:<44} {count:>6} {count * rows * width:>10,}")
for name, bits in sorted({**flop_bits, **memory_bits}.items()):
    if bits > FLOP_LIMIT:
        total += bits
        print(f"{name:<44} {'flops':>6} {bits:>10,}")
verdict = "meets" if total <= target else "misses"
print(f"{'total':<44} {'':>6} {total:>10,}  {verdict} the target of {target:,}")
