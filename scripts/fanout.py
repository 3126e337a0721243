#!/usr/bin/env python3
# ============================================================================
# fanout.py : loads of every flop output in a flat BLIF netlist
# ============================================================================
# usage: fanout.py BLIF [MIN_LOADS]
import collections
import re
import sys

FLOP = re.compile(r"^\$_(S?DFFE?|ALDFFE?|DFFSRE?)_\w*$")


def statements(path):
    pending = ""
    for line in open(path):
        if line.endswith("\\\n"):
            pending += line[:-2] + " "
        else:
            yield (pending + line).split()
            pending = ""


# Outputs of the kept modules and black boxes, which follow the top model
outputs = collections.defaultdict(set)
for words in statements(sys.argv[1]):
    if words and words[0] in (".model", ".outputs"):
        model = words[1] if words[0] == ".model" else model
        outputs[model].update(words[1:] if words[0] == ".outputs" else [])

# Loads per net and unit in the top model, a unit named by its source file
alias, loads, flops, top, cell = {}, collections.Counter(), [], None, None
for words in statements(sys.argv[1]):
    if words and words[0] == ".attr" and cell and words[1] == "src":
        found = re.search(r"grm_([a-z]+)", words[2])
        cell[2] = found.group(1) if found else "other"
    if not words or words[0] in (".attr", ".cname", ".param"):
        continue
    if cell:
        flop = FLOP.match(cell[0])
        for pin, net in cell[1]:
            if pin in outputs.get(cell[0], {"Y", "Q"}):
                if flop or pin == "copy_q":
                    flops.append((net, cell[2]))
            elif pin in ("D", "E") if flop else pin not in ("clk", "rst_n"):
                loads[net, cell[2]] += 1
    cell = None
    if words[0] == ".model":
        top, model = top or words[1], words[1]
    elif model != top:
        continue
    elif words[0] == ".outputs":
        loads.update((net, "pins") for net in words[1:])
    elif words[0] == ".subckt":
        cell = [words[1], [word.split("=", 1) for word in words[2:]], "other"]
    elif words[0] == ".conn":
        alias[words[2]] = words[1]

by_net = collections.defaultdict(collections.Counter)
for (net, unit), count in loads.items():
    while net in alias:
        net = alias[net]
    by_net[net][unit] += count

# Flops with at least MIN_LOADS loads, most first
rows = []
for net, unit in flops:
    total = sum(by_net[net].values())
    if total >= int(sys.argv[2] if len(sys.argv) > 2 else 200):
        rows.append((-total, by_net[net][unit] - total, net, by_net[net]))
print(f"{'loads':>7} {'outside':>7}  flop  loads by unit")
for total, outside, net, units in sorted(rows):
    text = " ".join(f"{name}={count}" for name, count in units.most_common())
    print(f"{-total:7d} {-outside:7d}  {net}  {text}")
