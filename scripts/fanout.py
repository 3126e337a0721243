#!/usr/bin/env python3
# ============================================================================
# fanout.py : loads of every flop output in a flat BLIF netlist
# ============================================================================
"""Count the input pins that every flop output drives.

The netlist is the one written by fanout.tcl. A load is one input pin of a
gate, a flop, a kept module or a RAM, or one top-level output. Clock and
reset pins are left out. Loads are given in total, outside the flop's own
unit and by unit, a unit being named by the source file of its cells
(grm_conn_req.sv is in conn). Loads from package functions are named by the
package.
"""
import argparse
import collections
import re
import sys

FLOP_TYPE = re.compile(r"^\$_(S?DFFE?|ALDFFE?|DFFSRE?|DLATCH)\w*_$")
GATE_OUTPUTS = {"Y", "Q"}
CLOCK_PINS = {"C", "R", "S", "clk", "rst_n"}
SOURCE = re.compile(r"grm_([a-z]+)")


def logical_lines(path):
    pending = ""
    with open(path) as blif:
        for raw in blif:
            raw = raw.rstrip("\n")
            if raw.endswith("\\"):
                pending += raw[:-1] + " "
                continue
            yield pending + raw
            pending = ""


def unit_of(src):
    found = SOURCE.search(src)
    return found.group(1) if found else "other"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("blif")
    parser.add_argument("--min", type=int, default=200, help="least total loads listed")
    parser.add_argument("--outside", type=int, default=0,
                        help="least loads outside the own unit listed")
    parser.add_argument("--match", default="")
    args = parser.parse_args()

    # Port directions of the kept modules and black boxes
    outputs = {}
    model = None
    for line in logical_lines(args.blif):
        if line.startswith(".model "):
            model = line.split()[1]
            outputs[model] = set()
        elif line.startswith(".outputs "):
            outputs[model].update(line.split()[1:])

    ids = {}
    parent = []

    def net(name):
        index = ids.get(name)
        if index is None:
            index = ids[name] = len(parent)
            parent.append(index)
        return index

    def find(index):
        root = index
        while parent[root] != root:
            root = parent[root]
        while parent[index] != root:
            parent[index], index = root, parent[index]
        return root

    # Cells of the top model
    units = {}
    loads = []
    flops = []
    top = None
    names_in = None
    cell = None

    def close(cell):
        if cell is None:
            return
        kind, pins, src, name = cell
        unit = units.setdefault(unit_of(src), len(units))
        outs = outputs.get(kind, GATE_OUTPUTS)
        for pin, wire in pins:
            if pin not in outs and pin not in CLOCK_PINS:
                loads.append((net(wire), unit))
        if FLOP_TYPE.match(kind):
            flops.append((net(dict(pins)["Q"]), name, unit))
        elif "copy_q" in outs:
            flops.append((net(dict(pins)["copy_q"]), kind, unit))

    for line in logical_lines(args.blif):
        words = line.split()
        if not words:
            continue
        if words[0] == ".model":
            close(cell)
            cell = None
            if top is None:
                top = words[1]
            model = words[1]
            continue
        if model != top:
            continue
        if words[0] == ".attr" and cell is not None and words[1] == "src":
            cell[2] = words[2]
            continue
        if words[0] == ".cname" and cell is not None:
            cell[3] = words[1]
            continue
        if words[0] == ".param" or words[0] == ".attr":
            continue
        close(cell)
        cell = None
        if words[0] == ".outputs":
            unit = units.setdefault("pins", len(units))
            loads.extend((net(w), unit) for w in words[1:])
        elif words[0] == ".conn":
            a, b = find(net(words[1])), find(net(words[2]))
            parent[b] = a
        elif words[0] == ".names":
            names_in = words[1:]
            continue
        elif names_in is not None and words == ["1", "1"] and len(names_in) == 2:
            a, b = find(net(names_in[0])), find(net(names_in[1]))
            parent[b] = a
        elif words[0] == ".subckt":
            pins = [tuple(word.split("=", 1)) for word in words[2:]]
            cell = [words[1], pins, "", ""]
        names_in = None
    close(cell)

    unit_names = {index: name for name, index in units.items()}
    count = collections.defaultdict(collections.Counter)
    for index, unit in loads:
        count[find(index)][unit] += 1

    names = {}
    for name, index in ids.items():
        names.setdefault(index, name)
    rows = []
    for index, cell_name, own in flops:
        root = find(index)
        total = sum(count[root].values())
        outside = total - count[root][own]
        label = names[index]
        if label.startswith("$"):
            label = cell_name
        if total >= args.min and outside >= args.outside and args.match in label:
            rows.append((total, outside, label, count[root]))
    rows.sort(key=lambda row: (-row[0], -row[1], row[2]))
    print(f"{'loads':>7} {'outside':>7}  flop  loads by unit")
    for total, outside, label, by_unit in rows:
        text = " ".join(f"{unit_names[u]}={n}" for u, n in by_unit.most_common())
        print(f"{total:7d} {outside:7d}  {label}  {text}")
    print(f"{len(flops)} flops, {len(rows)} listed", file=sys.stderr)


if __name__ == "__main__":
    main()
