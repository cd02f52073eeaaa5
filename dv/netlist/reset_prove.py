#!/usr/bin/env python3
"""Yosys script that proves a registered output's next value right after reset, for any unreset state."""

import argparse
import os
import re
import sys

# Share the netlist patterns of the flop lister beside this file
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from reset_flops import INSTANCE_RE, MODULE_RE, PIN_RE, RESET_FLOP  # noqa: E402

BUFFERS = re.compile(r"^(BUFx\w+|HB\dxp67)_ASAP7_75t_R$")
INVERTERS = re.compile(r"^INVx\w+_ASAP7_75t_R$")


def parse(text):
    """Map each module to its cells (cell, instance, pins)."""
    modules = {}
    for name, body in MODULE_RE.findall(text):
        modules[name] = [(cell, instance, dict((pin, net.strip()) for pin, net in PIN_RE.findall(pins)))
                         for cell, instance, pins in INSTANCE_RE.findall(body)]
    return modules


def plain(name):
    return name[1:].strip() if name.startswith("\\") else name.strip()


def reset_values(modules, module, prefix, out):
    """Collect the output net and reset value of every flop with a reset pin, by flattened name."""
    for cell, instance, pins in modules[module]:
        if cell == RESET_FLOP:
            if pins["RESETN"] == "rst_ni":
                out.append((prefix + plain(pins["QN"]), 1))
            elif pins["SETN"] == "rst_ni":
                out.append((prefix + plain(pins["QN"]), 0))
            else:
                sys.exit(f"reset_prove: {instance} has no reset from rst_ni")
        elif cell in modules:
            reset_values(modules, cell, prefix + plain(instance) + ".", out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--output", required=True, help="output port, driven by a flop through buffers")
    parser.add_argument("--value", type=int, choices=(0, 1), required=True, help="value to prove")
    parser.add_argument("--idle", nargs="+", required=True, help="input=value pairs")
    parser.add_argument("--liberty", nargs="+", required=True, help="combinational Liberty files")
    parser.add_argument("--sequential", required=True, help="sequential Liberty file, read as black boxes")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = parse(handle.read())
    if args.top not in modules:
        sys.exit(f"reset_prove: no module {args.top} in {args.netlist}")

    # Walk from the output back through buffers and inverters to its flop
    drivers = {}
    for cell, instance, pins in modules[args.top]:
        for pin in ("Y", "Q", "QN"):
            if pin in pins:
                drivers[pins[pin]] = (cell, pins, pin)
    net = args.output
    inversions = 0
    while True:
        if net not in drivers:
            sys.exit(f"reset_prove: {net} has no cell driver in {args.top}")
        cell, pins, pin = drivers[net]
        if BUFFERS.match(cell):
            net = pins["A"]
        elif INVERTERS.match(cell):
            net = pins["A"]
            inversions += 1
        elif cell == RESET_FLOP:
            inversions += pin == "QN"
            break
        else:
            sys.exit(f"reset_prove: {args.output} is not registered ({cell} drives {net})")
    data = plain(pins["D"])
    target = args.value ^ (inversions % 2)

    # Hold every flop with a reset at its reset value and the inputs idle
    values = []
    reset_values(modules, args.top, "", values)
    sets = [f"-set {pair.split('=')[0]} {pair.split('=')[1]}" for pair in args.idle]
    sets += [f"-set {name} {value}" for name, value in values]
    lines = [f"read_liberty -lib {args.sequential}"]
    lines += [f"read_liberty -ignore_miss_func {path}" for path in args.liberty]
    lines += [f"read_verilog {args.netlist}", f"hierarchy -top {args.top}",
              "setattr -mod -unset keep_hierarchy *", "flatten", f"hierarchy -top {args.top}",
              f"sat -ignore_unknown_cells {' '.join(sets)} -prove {data} {target}", ""]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"reset_prove: {args.output} is {args.value} after reset if {data} is {target}, "
          f"with {len(values)} flops at their reset value")


if __name__ == "__main__":
    main()
