#!/usr/bin/env python3
# FP divide, square root and conversion vectors for the reference model
#
# Same line format as dv/tests/gen_fp_vectors.py: "rm a b c result flags" in
# hex, with b and c zero. Round-to-odd (rm 5) is derived from round towards
# zero, because the binding has no odd rounding mode.

import argparse
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("gen_ref_fp_extra: softfloatpy is not installed (pip install softfloatpy)")

FORMATS = {"f16": (5, 10), "f32": (8, 23), "f64": (11, 52)}
SF_TYPE = {"f16": sf.Float16, "f32": sf.Float32, "f64": sf.Float64}
ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
ROD = 5
NV = 0x10
NX = 0x01


def width_of(fmt):
    exp_w, man_w = FORMATS[fmt]
    return 1 + exp_w + man_w


def to_sf(fmt, bits):
    return SF_TYPE[fmt].from_bytes(bits.to_bytes(width_of(fmt) // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def fp_operand(rng, fmt):
    """A third special values, a third subnormal or tiny, a third random."""
    exp_w, man_w = FORMATS[fmt]
    width = width_of(fmt)
    exp_max = (1 << exp_w) - 1
    sign = rng.getrandbits(1) << (width - 1)
    pick = rng.randrange(3)
    if pick == 0:
        one = ((1 << (exp_w - 1)) - 1) << man_w
        return sign | rng.choice([
            0, exp_max << man_w, (exp_max << man_w) | (1 << (man_w - 1)), (exp_max << man_w) | 1,
            1, (1 << man_w) - 1, 1 << man_w, ((exp_max - 1) << man_w) | ((1 << man_w) - 1),
            one, one | 1, one - 1, one + (1 << (man_w - 1)),
        ])
    if pick == 1:
        return sign | rng.randrange(1, 4 << man_w)
    return rng.getrandbits(width)


def int_operand(rng, bits):
    pick = rng.randrange(4)
    if pick == 0:
        return rng.choice([0, 1, (1 << bits) - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1])
    if pick == 1:
        return rng.getrandbits(rng.randrange(1, bits + 1))
    if pick == 2:
        return ((1 << bits) - 1) ^ rng.getrandbits(rng.randrange(1, bits + 1))
    return rng.getrandbits(bits)


def to_int(fmt, bits, width, signed, rm):
    """Convert through the 32- or 64-bit routine, then saturate to width."""
    wide = 32 if width <= 32 else 64
    name = f"{fmt}_to_{'i' if signed else 'ui'}{wide}"
    sf.set_exception_flags(0)
    value = getattr(sf, name)(to_sf(fmt, bits), ROUNDING[rm], True)
    flags = int(sf.get_exception_flags())
    raw = int.from_bytes(value.to_bytes(), "big")
    if signed and raw >> (wide - 1):
        raw -= 1 << wide
    low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
    if raw > high:
        raw, flags = high, NV
    elif raw < low:
        raw, flags = low, NV
    return raw & ((1 << width) - 1), flags


def from_int(value, width, signed, fmt):
    wide = 32 if width <= 32 else 64
    if signed and value >> (width - 1):
        value -= 1 << width
    value &= (1 << wide) - 1
    kind = sf.Int32 if wide == 32 and signed else sf.Int64 if signed else sf.UInt32 if wide == 32 else sf.UInt64
    sf.set_exception_flags(0)
    result = getattr(sf, f"{'i' if signed else 'ui'}{wide}_to_{fmt}")(
        kind.from_bytes(value.to_bytes(wide // 8, "big")))
    return from_sf(result), int(sf.get_exception_flags())


def compute(op, src, dst, rm, a, b):
    if op in ("f2i", "f2u"):
        return to_int(src, a, int(dst), op == "f2i", rm)
    if op in ("i2f", "u2f"):
        sf.set_rounding_mode(ROUNDING[rm])
        return from_int(a, int(src), op == "i2f", dst)

    # Round to odd is round towards zero with the LSB forced on inexact results
    sf.set_rounding_mode(ROUNDING[1 if rm == ROD else rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    if op == "div":
        result = from_sf(getattr(sf, f"{src}_div")(to_sf(src, a), to_sf(src, b)))
    elif op == "sqrt":
        result = from_sf(getattr(sf, f"{src}_sqrt")(to_sf(src, a)))
    else:
        result = from_sf(getattr(sf, f"{src}_to_{dst}")(to_sf(src, a)))
    flags = int(sf.get_exception_flags())
    if rm == ROD and flags & NX:
        result |= 1
    return result, flags


def main():
    parser = argparse.ArgumentParser(description="Generate FP divide, square root and conversion vectors")
    parser.add_argument("--op", required=True, choices=("div", "sqrt", "cvt", "rod", "f2i", "f2u", "i2f", "u2f"))
    parser.add_argument("--src", required=True, help="source format, or integer width for i2f and u2f")
    parser.add_argument("--dst", required=True, help="destination format, or integer width for f2i and f2u")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for index in range(args.count):
        rm = ROD if args.op == "rod" else index % 5
        op = "cvt" if args.op == "rod" else args.op
        if op in ("i2f", "u2f"):
            a = int_operand(rng, int(args.src))
            a_digits = max(int(args.src) // 4, 2)
        else:
            a = fp_operand(rng, args.src)
            a_digits = width_of(args.src) // 4
        b = fp_operand(rng, args.src) if op == "div" else 0
        result, flags = compute(op, args.src, args.dst, rm, a, b)
        if op not in ("f2i", "f2u"):
            dst_width = width_of(args.dst)
            exp_w, man_w = FORMATS[args.dst]
            if (result >> man_w) & ((1 << exp_w) - 1) == (1 << exp_w) - 1 and result & ((1 << man_w) - 1):
                result = (((1 << exp_w) - 1) << man_w) | (1 << (man_w - 1))
            digits = dst_width // 4
        else:
            digits = max(int(args.dst) // 4, 2)
        lines.append(f"{rm:x} {a:0{a_digits}x} {b:0{a_digits}x} 0 {result:0{digits}x} {flags:02x}\n")

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_ref_fp_extra: cannot write {args.out}: {error}")
    print(f"gen_ref_fp_extra: {args.count} {args.op} vectors, {args.src} -> {args.dst}, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001, report any failure as a non-zero exit
        print(f"gen_ref_fp_extra: error: {error}", file=sys.stderr)
        sys.exit(1)
