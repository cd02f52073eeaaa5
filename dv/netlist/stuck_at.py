#!/usr/bin/env python3
"""Copy of a netlist with one net stuck at 0, for a deliberate test bug."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--pin", required=True, help="net to hold at 0, for example report_o[0]")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()
    net = re.escape(args.pin)

    # Find the one driver of the net, a cell output or an assign
    cell_output = re.compile(rf"\.(Y|Q|QN|CON|SN)\(\s*{net}\s*\)")
    assign = re.compile(rf"^(\s*assign\s+{net}\s*=\s*)[^;]+;", re.M)
    drivers = len(cell_output.findall(text)) + len(assign.findall(text))
    if drivers != 1:
        sys.exit(f"stuck_at: {args.pin} has {drivers} drivers in {args.netlist}, expected exactly one")

    # Cut the driver off and tie the net to 0 at the end of the top module
    if cell_output.search(text):
        text = cell_output.sub(lambda match: f".{match.group(1)}(stuck_at_open)", text)
        tie = f"  wire stuck_at_open;\n  assign {args.pin} = 1'b0;\n"
        last = text.rfind("endmodule")
        text = text[:last] + tie + text[last:]
    else:
        text = assign.sub(lambda match: f"{match.group(1)}1'b0;", text)

    with open(args.out, "w") as handle:
        handle.write(text)
    print(f"stuck_at: {args.pin} held at 0 in {args.out}")


if __name__ == "__main__":
    main()
