#!/usr/bin/env python3
"""Inputs and expected-value file of the vfrec7 and vfrsqrt7 sweep."""

import argparse
import random
import struct
import sys

# format code: (exponent bits, fraction bits)
FORMATS = {1: (5, 10), 2: (8, 23), 3: (11, 52)}
FORMAT_NAMES = {1: "f16", 2: "f32", 3: "f64"}
OP_REC7 = 0
OP_RSQRT7 = 1
OTHER_MODES = (1, 2, 3, 4)


def pack(sign, exponent, fraction, fmt):
    exp_bits, frac_bits = FORMATS[fmt]
    return (sign << (exp_bits + frac_bits)) | (exponent << frac_bits) | fraction


def specials(fmt):
    """Zeros, infinities, NaNs and the edges of the normal and subnormal ranges."""
    exp_bits, frac_bits = FORMATS[fmt]
    top = (1 << exp_bits) - 1
    frac_all = (1 << frac_bits) - 1
    quiet = 1 << (frac_bits - 1)
    values = []
    for sign in (0, 1):
        values += [
            pack(sign, 0, 0, fmt),
            pack(sign, top, 0, fmt),
            pack(sign, top, quiet, fmt),
            pack(sign, top, frac_all, fmt),
            pack(sign, top, 1, fmt),
            pack(sign, top, quiet - 1, fmt),
            pack(sign, 0, 1, fmt),
            pack(sign, 0, frac_all, fmt),
            pack(sign, 1, 0, fmt),
            pack(sign, top - 1, frac_all, fmt),
        ]
    return values


def subnormals(fmt, rng):
    """Every leading-one position, with every 7-bit pattern below it."""
    _, frac_bits = FORMATS[fmt]
    values = []
    for position in range(frac_bits):
        for index in range(128):
            if position >= 7:
                fraction = (1 << position) | (index << (position - 7))
                fraction |= rng.getrandbits(position - 7) if position > 7 else 0
            else:
                fraction = (1 << position) | (index >> (7 - position))
            for sign in (0, 1):
                values.append(pack(sign, 0, fraction, fmt))
    return values


def table_space(fmt, rng, exponents, low_patterns):
    """Every table index (7 leading fraction bits) at the given exponents."""
    _, frac_bits = FORMATS[fmt]
    low_bits = frac_bits - 7
    values = []
    for exponent in exponents:
        for index in range(128):
            for pattern in low_patterns:
                if pattern == "zero":
                    low = 0
                elif pattern == "ones":
                    low = (1 << low_bits) - 1
                else:
                    low = rng.getrandbits(low_bits)
                for sign in (0, 1):
                    values.append(pack(sign, exponent, (index << low_bits) | low, fmt))
    return values


def near_edges(value, fmt):
    """Values whose rounding mode can matter: subnormals, zeros, and exponents at either end."""
    exp_bits, frac_bits = FORMATS[fmt]
    exponent = (value >> frac_bits) & ((1 << exp_bits) - 1)
    return exponent <= 2 or exponent >= (1 << exp_bits) - 3


def build_records(seed):
    rng = random.Random(seed)
    records = []

    # f16, every encoding in every mode
    for value in range(1 << 16):
        for rm in range(5):
            records.append((1, OP_REC7, rm, value))
        records.append((1, OP_RSQRT7, 0, value))
        records.append((1, OP_RSQRT7, rng.choice(OTHER_MODES), value))

    # f32 and f64, the table space at chosen exponents plus every subnormal shape
    f32_values = table_space(2, rng, range(256), ("zero", "random"))
    f32_values += table_space(2, rng, (0, 1, 127, 254), ("ones",))
    f64_values = []
    for exponent in range(2048):
        for index in (0, 1, 2, 31, 32, 63, 64, 65, 96, 126, 127):
            low = rng.getrandbits(45)
            f64_values += [pack(sign, exponent, (index << 45) | low, 3) for sign in (0, 1)]
    f64_values += table_space(3, rng, (0, 1, 2, 1021, 1022, 1023, 1024, 1025, 2045, 2046, 2047),
                              ("zero", "ones", "random"))
    for fmt, values in ((2, f32_values), (3, f64_values)):
        values = values + subnormals(fmt, rng) + specials(fmt)
        for value in values:
            records.append((fmt, OP_REC7, 0, value))
            records.append((fmt, OP_RSQRT7, 0, value))
            if near_edges(value, fmt):
                for rm in OTHER_MODES:
                    records.append((fmt, OP_REC7, rm, value))
                records.append((fmt, OP_RSQRT7, rng.choice(OTHER_MODES), value))
    return records


def write_inputs(records, path):
    with open(path, "wb") as handle:
        for fmt, op, rm, value in records:
            handle.write(struct.pack("<QBBB5x", value, fmt, op, rm))


def read_inputs(path):
    data = open(path, "rb").read()
    return [struct.unpack_from("<QBBB", data, offset) for offset in range(0, len(data), 16)]


def read_signature(path, count):
    """Spike writes one 16-byte granule per line, most significant byte first."""
    outputs = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            outputs.append((int(line[16:32], 16), int(line[0:16], 16)))
            if len(outputs) == count:
                break
    return outputs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    make = sub.add_parser("inputs", help="write the binary input list")
    make.add_argument("--seed", type=int, default=7)
    make.add_argument("--out", required=True)
    vectors = sub.add_parser("vectors", help="join inputs and Spike's results")
    vectors.add_argument("--inputs", required=True)
    vectors.add_argument("--signature", required=True)
    vectors.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.command == "inputs":
        records = build_records(args.seed)
        write_inputs(records, args.out)
        counts = {}
        for fmt, _, _, _ in records:
            counts[FORMAT_NAMES[fmt]] = counts.get(FORMAT_NAMES[fmt], 0) + 1
        summary = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
        print(f"estimate_sweep: {len(records)} records ({summary})")
        return 0

    inputs = read_inputs(args.inputs)
    outputs = read_signature(args.signature, len(inputs))
    if len(outputs) != len(inputs):
        print(f"estimate_sweep: Spike returned {len(outputs)} results for {len(inputs)} inputs")
        return 1
    with open(args.out, "w") as handle:
        for (value, fmt, op, rm), (result, flags) in zip(inputs, outputs):
            handle.write(f"{fmt} {op} {rm} {value:x} {result:x} {flags:x}\n")
    print(f"estimate_sweep: wrote {len(inputs)} vectors")
    return 0


if __name__ == "__main__":
    sys.exit(main())
