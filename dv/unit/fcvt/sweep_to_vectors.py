#!/usr/bin/env python3
# Spike estimate sweep to unit vectors
#
# Reads the joined sweep file of dv/sw/estimate_sweep.py ("format op rm value
# result flags", one record per element, all of Spike's making) and packs the
# records into micro-ops for tb_fcvt_unit, one file per format and operation.
# A micro-op holds records of one rounding mode in sweep order, and a short one
# is filled up by repeating its last record.

import argparse
import os
import sys

OPS = {0: ("rec7", 40), 1: ("rsqrt7", 41)}
FORMATS = {1: ("f16", 16), 2: ("f32", 32), 3: ("f64", 64)}


def pack(fmt, op, rm, records):
    width = FORMATS[fmt][1]
    slots = 64 // width
    records = records + [records[-1]] * (slots - len(records))
    word = result = flags = 0
    for slot, (value, out, out_flags) in enumerate(records):
        word |= value << (slot * width)
        result |= out << (slot * width)
        flags |= out_flags << (5 * slot)
    return f"{OPS[op][1]:02x} {fmt:x} 0 0 {rm:x} {word:016x} {0:016x} {result:016x} {flags:010x}\n"


def main():
    parser = argparse.ArgumentParser(description="Pack Spike's estimate sweep into unit vectors")
    parser.add_argument("--sweep", required=True)
    parser.add_argument("--outdir", required=True)
    args = parser.parse_args()

    groups = {}
    current = {}
    try:
        with open(args.sweep, encoding="ascii") as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if len(fields) != 6:
                    sys.exit(f"sweep_to_vectors: {args.sweep} line {number} does not parse")
                fmt, op, rm = int(fields[0]), int(fields[1]), int(fields[2])
                value, out, out_flags = (int(field, 16) for field in fields[3:])
                if fmt not in FORMATS or op not in OPS or rm > 4 or out_flags > 0x1F:
                    sys.exit(f"sweep_to_vectors: {args.sweep} line {number} is out of range")
                lines = groups.setdefault((fmt, op), [])
                pending = current.setdefault((fmt, op, rm), [])
                pending.append((value, out, out_flags))
                if len(pending) == 64 // FORMATS[fmt][1]:
                    lines.append(pack(fmt, op, rm, pending))
                    pending.clear()
    except OSError as error:
        sys.exit(f"sweep_to_vectors: cannot read {args.sweep}: {error}")
    for (fmt, op, rm), pending in current.items():
        if pending:
            groups[(fmt, op)].append(pack(fmt, op, rm, pending))
    if not groups:
        sys.exit(f"sweep_to_vectors: {args.sweep} holds no records")

    # Write one file per format and operation, and the index the testbench reads
    os.makedirs(args.outdir, exist_ok=True)
    index = []
    for (fmt, op), lines in sorted(groups.items()):
        name = f"spike_{OPS[op][0]}_{FORMATS[fmt][0]}"
        with open(os.path.join(args.outdir, f"{name}.vec"), "w", encoding="ascii") as handle:
            handle.writelines(lines)
        index.append(f"{name} {name}.vec\n")
        print(f"sweep_to_vectors: {name} {len(lines)} micro-ops")
    with open(os.path.join(args.outdir, "index.txt"), "w", encoding="ascii") as handle:
        handle.writelines(index)
    return 0


if __name__ == "__main__":
    sys.exit(main())
