#!/usr/bin/env python3
"""Netlist wrapper with an RTL shadow for the top-level gate-level build."""

import argparse
import os
import re
import sys

PORT_RE = re.compile(r"^\s*(input|output)\s+(.+?)\s+(\w+)\s*,?\s*$")
PARAM_RE = re.compile(r"parameter\s+(?:type\s+)?(?:[\w:]+\s+)?(\w+)\s*=")
MODULE_RE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)

# AXI request fields, each with the valid that qualifies it, or none when always compared
AXI_REQ_FIELDS = [("aw_valid", None), ("aw", "aw_valid"), ("w_valid", None), ("w", "w_valid"),
                  ("b_ready", None), ("ar_valid", None), ("ar", "ar_valid"), ("r_ready", None)]


def write_if_changed(path, text):
    """Leave an identical file untouched, so that Verilator and make see nothing new."""
    if os.path.exists(path):
        with open(path) as handle:
            if handle.read() == text:
                return
    with open(path, "w") as handle:
        handle.write(text)


def read_header(path, unit):
    """Return the module header of unit, from its module line through the closing parenthesis."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    start = next((i for i, line in enumerate(lines) if re.match(rf"^module\s+{unit}\b", line)), None)
    if start is None:
        sys.exit(f"netlist_shadow: no module {unit} in {path}")
    end = next((i for i in range(start, len(lines)) if re.match(r"^\);", lines[i])), None)
    if end is None:
        sys.exit(f"netlist_shadow: no end of the port list of {unit} in {path}")
    return lines[start:end + 1]


def qualifier(name, outputs):
    """Name the valid output that qualifies a payload output, or None."""
    if "valid" in name or "ready" in name or not name.endswith("_o"):
        return None
    stem = name[:-2]
    candidates = [stem + "_valid_o"]
    if "_" in stem:
        candidates.append(stem.rsplit("_", 1)[0] + "_valid_o")
    return next((c for c in candidates if c in outputs), None)


def rename_netlist(source, target, suffix):
    """Copy a netlist with every module it defines renamed, so the RTL of the same name can sit beside it."""
    with open(source) as handle:
        text = handle.read()
    names = MODULE_RE.findall(text)
    if not names:
        sys.exit(f"netlist_shadow: no module in {source}")
    for name in sorted(set(names), key=len, reverse=True):
        pattern = rf"(?<=[\s(]){re.escape(name)}(?=\s)" if name.startswith("\\") else \
            rf"(?<![\w\\$.]){re.escape(name)}(?![\w$])"
        renamed = name + suffix
        text = re.sub(pattern, lambda _: renamed, text)
    write_if_changed(target, text)
    return names


def rename_rtl(source, target, unit):
    """Copy the unit's RTL file with its module renamed for the shadow."""
    with open(source) as handle:
        text = handle.read()
    text, count = re.subn(rf"^module\s+{unit}\b", f"module {unit}_rtl", text, count=1, flags=re.M)
    if count != 1:
        sys.exit(f"netlist_shadow: no module {unit} in {source}")
    write_if_changed(target, text)


def connections(ports, rename_outputs):
    lines = []
    width = max(len(name) for _, _, name in ports)
    for index, (direction, _, name) in enumerate(ports):
        signal = name + "_rtl" if rename_outputs and direction == "output" else name
        comma = "," if index < len(ports) - 1 else ""
        lines.append(f"      .{name.ljust(width)}({signal}){comma}")
    return lines


def compare_lines(direction_ports):
    outputs = {name for direction, _, name in direction_ports if direction == "output"}
    lines = []
    for direction, _, name in direction_ports:
        if direction != "output":
            continue
        if name == "axi_req_o":
            for field, valid in AXI_REQ_FIELDS:
                guard = f"{name}.{valid} && " if valid else ""
                lines.append(f"      if ({guard}{name}.{field} != {name}_rtl.{field}) "
                             f"mismatch(\"{name}.{field}\", $sformatf(\"%h\", {name}.{field}), "
                             f"$sformatf(\"%h\", {name}_rtl.{field}));")
            continue
        valid = qualifier(name, outputs)
        guard = f"{valid} && " if valid else ""
        lines.append(f"      if ({guard}{name} != {name}_rtl) mismatch(\"{name}\", $sformatf(\"%h\", {name}), "
                     f"$sformatf(\"%h\", {name}_rtl));")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--rtl", required=True, help="RTL file that defines the unit")
    parser.add_argument("--netlist", required=True, help="synthesis netlist of the unit")
    parser.add_argument("--out", required=True, help="folder for the three generated files")
    parser.add_argument("--probes", help="file of probe blocks to include in the wrapper")
    args = parser.parse_args()

    unit = args.unit
    os.makedirs(args.out, exist_ok=True)
    print(f"netlist_shadow: {unit} from {args.netlist}")

    # Rename the netlist modules and the RTL module
    names = rename_netlist(args.netlist, os.path.join(args.out, f"{unit}_gates.v"), "_gates")
    if unit not in names:
        sys.exit(f"netlist_shadow: {args.netlist} does not define {unit}")
    rename_rtl(args.rtl, os.path.join(args.out, f"{unit}_rtl.sv"), unit)

    # Parse the ports and parameters of the RTL header
    header = read_header(args.rtl, unit)
    ports = [PORT_RE.match(line).groups() for line in header if PORT_RE.match(line)]
    params = [PARAM_RE.search(line).group(1) for line in header if PARAM_RE.search(line)]
    if not ports:
        sys.exit(f"netlist_shadow: no ports parsed for {unit}")
    outputs = [(kind, name) for direction, kind, name in ports if direction == "output"]
    print(f"netlist_shadow: {unit} has {len(ports)} ports, {len(outputs)} of them outputs, "
          f"and {len(params)} parameters")

    # Write the wrapper
    body = [f"// Generated by dv/netlist/netlist_shadow.py from {args.rtl}, do not edit", ""]
    body += header
    body += ["", "  // Netlist", f"  {unit}_gates u_gates ("]
    body += connections(ports, False)
    body += ["  );", "", "  // RTL shadow"]
    body += [f"  {kind} {name}_rtl;" for kind, name in outputs]
    body.append("")
    if params:
        body.append(f"  {unit}_rtl #(")
        body += [f"      .{name}({name})" + ("," if i < len(params) - 1 else "") for i, name in enumerate(params)]
        body.append("  ) u_rtl (")
    else:
        body.append(f"  {unit}_rtl u_rtl (")
    body += connections(ports, True)
    body += ["  );", ""]
    body += [
        "  // Compare the ports from the first reset on",
        "  bit compare_on = !$test$plusargs(\"netlist_compare_off\");",
        "  bit reset_seen = 1'b0;",
        "  longint unsigned compared = 0;",
        "  longint unsigned mismatches = 0;",
        "",
        "  function automatic void mismatch(string port, string netlist, string rtl);",
        "    mismatches++;",
        f"    $error(\"netlist {unit}: %s is %s, the RTL shadow has %s\", port, netlist, rtl);",
        "  endfunction",
        "",
        "  always @(negedge clk_i) begin",
        "    if (!rst_ni) begin",
        "      reset_seen <= 1'b1;",
        "    end else if (reset_seen && compare_on) begin",
        "      compared++;",
    ]
    body += compare_lines(ports)
    body += [
        "    end",
        "  end",
        "",
        "  final begin",
        f"    $display(\"netlist {unit}: ports compared with the RTL shadow in %0d cycles, %0d mismatches\",",
        "             compared, mismatches);",
        "  end",
    ]
    if args.probes:
        body += ["", f"  `include \"{os.path.basename(args.probes)}\""]
    body += ["", "endmodule", ""]
    write_if_changed(os.path.join(args.out, f"{unit}_wrapper.sv"), "\n".join(body))


if __name__ == "__main__":
    main()
