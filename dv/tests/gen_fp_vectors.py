#!/usr/bin/env python3
# FP test vector generator
#
# Expected values come from Berkeley SoftFloat 3 through softfloatpy, with
# tininess detected after rounding. Every NaN result is rewritten as the
# RISC-V canonical NaN, so the file is correct whichever NaN specialization
# the installed binding was built with.

import argparse
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("gen_fp_vectors: softfloatpy is not installed (pip install softfloatpy)")

FORMATS = {
    "bf16": (8, 7),
    "f16": (5, 10),
    "f32": (8, 23),
    "f64": (11, 52),
}
WIDER = {"bf16": "f32", "f16": "f32", "f32": "f64"}
SF_TYPE = {"bf16": sf.BFloat16, "f16": sf.Float16, "f32": sf.Float32, "f64": sf.Float64}
ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
ARITH_OPS = ("add", "sub", "mul", "fma")
OTHER_OPS = ("min", "max", "feq", "flt", "fle", "class", "sgnj", "sgnjn", "sgnjx")


class Format:
    def __init__(self, name):
        self.name = name
        self.exp_w, self.man_w = FORMATS[name]
        self.width = 1 + self.exp_w + self.man_w
        self.exp_max = (1 << self.exp_w) - 1
        self.man_mask = (1 << self.man_w) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.qnan = (self.exp_max << self.man_w) | (1 << (self.man_w - 1))
        self.digits = self.width // 4

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_w) | (man & self.man_mask)

    def fields(self, bits):
        return bits >> (self.width - 1), (bits >> self.man_w) & self.exp_max, bits & self.man_mask

    def is_nan(self, bits):
        _, exp, man = self.fields(bits)
        return exp == self.exp_max and man != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.man_w - 1)) & 1

    def is_zero(self, bits):
        return bits & ~self.sign_bit == 0

    def to_sf(self, bits):
        return SF_TYPE[self.name].from_bytes(bits.to_bytes(self.width // 8, "big"))

    @staticmethod
    def from_sf(value):
        return int.from_bytes(value.to_bytes(), "big")

    # Operand pools
    def specials(self, rng):
        sign = rng.getrandbits(1)
        one_exp = (1 << (self.exp_w - 1)) - 1
        choices = [
            self.pack(sign, 0, 0),
            self.pack(sign, self.exp_max, 0),
            self.qnan | (sign << (self.width - 1)),
            self.pack(sign, self.exp_max, (1 << (self.man_w - 1)) | rng.getrandbits(self.man_w - 1)),
            self.pack(sign, self.exp_max, rng.randrange(1, 1 << (self.man_w - 1))),
            self.pack(sign, 0, 1),
            self.pack(sign, 0, self.man_mask),
            self.pack(sign, 1, 0),
            self.pack(sign, self.exp_max - 1, self.man_mask),
            self.pack(sign, one_exp, 0),
            self.pack(sign, self.exp_max - 1, self.man_mask - rng.randrange(4)),
            self.pack(sign, self.exp_max - 1, rng.getrandbits(self.man_w)),
            self.pack(sign, self.exp_max - 2, self.man_mask),
            self.pack(sign, one_exp, 1),
            self.pack(sign, one_exp - 1, self.man_mask),
        ]
        return rng.choice(choices)

    def tiny(self, rng):
        sign = rng.getrandbits(1)
        pick = rng.randrange(4)
        if pick == 0:
            return self.pack(sign, 0, rng.randrange(1, 1 << self.man_w))
        if pick == 1:
            return self.pack(sign, 0, rng.getrandbits(rng.randrange(1, self.man_w + 1)) | 1)
        if pick == 2:
            return self.pack(sign, rng.randrange(1, 4), rng.getrandbits(self.man_w))
        return self.pack(sign, 1, rng.getrandbits(self.man_w))

    def random(self, rng):
        return rng.getrandbits(self.width)

    def near(self, rng, bits):
        # Place a value within two binades of bits, often cancelling
        sign, exp, man = self.fields(bits)
        pick = rng.randrange(4)
        if exp in (0, self.exp_max) or pick == 0:
            return self.random(rng)
        if pick == 1:
            delta = rng.randrange(-3, 4)
            return self.pack(sign ^ 1, exp, (man + delta) & self.man_mask)
        new_exp = min(max(exp + rng.randrange(-2, 3), 0), self.exp_max - 1)
        return self.pack(rng.getrandbits(1), new_exp, rng.getrandbits(self.man_w))

    def halfway(self, rng, bits):
        # Give a value at half an ulp (or an odd multiple of it) of bits
        sign, exp, _ = self.fields(bits)
        half_exp = exp - self.man_w - 1 + rng.randrange(-1, 2)
        if exp in (0, self.exp_max) or half_exp < 1:
            return self.tiny(rng)
        man = 0 if rng.getrandbits(1) else rng.getrandbits(2) << (self.man_w - 2)
        return self.pack(sign ^ rng.getrandbits(1), half_exp, man)


def widen(src, dst, bits):
    """Convert bits of format src exactly to format dst (no flags, NaN kept as NaN)."""
    if src.is_nan(bits):
        quiet = (bits >> (src.man_w - 1)) & 1
        return dst.pack(bits >> (src.width - 1), dst.exp_max, (quiet << (dst.man_w - 1)) | 1)
    convert = getattr(sf, f"{src.name}_to_{dst.name}")
    return Format.from_sf(convert(src.to_sf(bits)))


def classify(fmt, bits):
    sign, exp, man = fmt.fields(bits)
    if exp == fmt.exp_max:
        if man == 0:
            return 1 << (0 if sign else 7)
        return 1 << (8 if fmt.is_snan(bits) else 9)
    if exp == 0:
        if man == 0:
            return 1 << (3 if sign else 4)
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def compute(op, src, dst, wide_a, rm, a, b, c):
    """Return (result, flags) of one vector."""
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)

    # Sign injection and classify never raise flags
    if op in ("sgnj", "sgnjn", "sgnjx"):
        b_sign = b >> (src.width - 1)
        a_sign = a >> (src.width - 1)
        new_sign = {"sgnj": b_sign, "sgnjn": b_sign ^ 1, "sgnjx": a_sign ^ b_sign}[op]
        return (a & ~src.sign_bit) | (new_sign << (src.width - 1)), 0
    if op == "class":
        return classify(src, a), 0

    # Compares
    if op not in ARITH_OPS:
        x, y = src.to_sf(a), src.to_sf(b)
    if op == "feq":
        result = int(getattr(sf, f"{src.name}_eq")(x, y))
        return result, int(sf.get_exception_flags())
    if op == "flt":
        result = int(getattr(sf, f"{src.name}_lt")(x, y))
        return result, int(sf.get_exception_flags())
    if op == "fle":
        result = int(getattr(sf, f"{src.name}_le")(x, y))
        return result, int(sf.get_exception_flags())

    # Minimum and maximum as minimumNumber and maximumNumber, with -0 below +0
    if op in ("min", "max"):
        flags = 0x10 if src.is_snan(a) or src.is_snan(b) else 0
        if src.is_nan(a) and src.is_nan(b):
            return src.qnan, flags
        if src.is_nan(a):
            return b, flags
        if src.is_nan(b):
            return a, flags
        if src.is_zero(a) and src.is_zero(b):
            a_less = (a >> (src.width - 1)) > (b >> (src.width - 1))
        else:
            a_less = bool(getattr(sf, f"{src.name}_lt_quiet")(x, y))
        if op == "min":
            return (a if a_less else b), flags
        return (b if a_less else a), flags

    # Arithmetic, with narrow operands widened exactly first (a signaling NaN stays signaling)
    if dst is not src:
        a = a if wide_a else widen(src, dst, a)
        b = widen(src, dst, b)
    x, y = dst.to_sf(a), dst.to_sf(b)
    if op == "add":
        value = getattr(sf, f"{dst.name}_add")(x, y)
    elif op == "sub":
        value = getattr(sf, f"{dst.name}_sub")(x, y)
    elif op == "mul":
        value = getattr(sf, f"{dst.name}_mul")(x, y)
    else:
        value = getattr(sf, f"{dst.name}_mul_add")(x, y, dst.to_sf(c))
    return Format.from_sf(value), int(sf.get_exception_flags())


def make_operands(rng, index, op, src, dst, wide_a):
    """Draw a, b and c for vector index, a third each special, tiny and random."""
    a_fmt = dst if wide_a else src
    category = index % 3
    if category == 0:
        a = a_fmt.specials(rng) if rng.getrandbits(1) else a_fmt.random(rng)
        b = src.specials(rng) if rng.getrandbits(1) else src.random(rng)
        if rng.randrange(4) == 0 and not wide_a:
            b = src.halfway(rng, a)
    elif category == 1:
        a = a_fmt.tiny(rng)
        b = src.tiny(rng) if rng.randrange(4) else src.specials(rng)
    else:
        a = a_fmt.random(rng)
        b = src.near(rng, a) if not wide_a and rng.getrandbits(1) else src.random(rng)

    # Put the wide a next to the widened b so that the close path is reached
    if wide_a and rng.randrange(3) == 0 and not src.is_nan(b):
        b_wide = widen(src, dst, b)
        a = dst.near(rng, b_wide)

    c = 0
    if op == "fma":
        pick = rng.randrange(3)
        c = [dst.specials, dst.tiny, dst.random][pick](rng)
    return a, b, c


def main():
    parser = argparse.ArgumentParser(description="Generate FP test vectors with softfloatpy")
    parser.add_argument("--op", required=True, choices=ARITH_OPS + OTHER_OPS)
    parser.add_argument("--fmt", required=True, choices=sorted(FORMATS))
    parser.add_argument("--wide", action="store_true", help="result in the next wider format")
    parser.add_argument("--wide-a", action="store_true", help="operand a already wide")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Check the combination
    if args.wide and args.op not in ARITH_OPS:
        parser.error(f"--wide is not defined for {args.op}")
    if args.wide and args.fmt not in WIDER:
        parser.error(f"--wide needs bf16, f16 or f32, not {args.fmt}")
    if args.fmt == "bf16" and not (args.wide and args.op == "fma"):
        parser.error("bf16 is defined only for the widening fma")
    if args.wide_a and (not args.wide or args.op not in ("add", "sub")):
        parser.error("--wide-a needs --wide and add or sub")
    if args.count <= 0:
        parser.error("--count must be positive")

    src = Format(args.fmt)
    dst = Format(WIDER[args.fmt]) if args.wide else src
    rng = random.Random(args.seed)
    rm_counts = [0] * 5
    nan_fixed = 0
    flag_counts = {name: 0 for name in ("nv", "dz", "of", "uf", "nx")}

    # Generate and write
    lines = []
    for index in range(args.count):
        rm = index % 5
        a, b, c = make_operands(rng, index, args.op, src, dst, args.wide_a)
        result, flags = compute(args.op, src, dst, args.wide_a, rm, a, b, c)
        if args.op in ARITH_OPS + ("min", "max") and dst.is_nan(result):
            if result != dst.qnan:
                nan_fixed += 1
            result = dst.qnan
        rm_counts[rm] += 1
        for bit, name in enumerate(("nx", "uf", "of", "dz", "nv")):
            if flags >> bit & 1:
                flag_counts[name] += 1

        a_digits = dst.digits if args.wide_a else src.digits
        c_digits = dst.digits
        if args.op in ("feq", "flt", "fle"):
            result_text = f"{result:x}"
        elif args.op == "class":
            result_text = f"{result:03x}"
        else:
            result_text = f"{result:0{dst.digits}x}"
        lines.append(f"{rm:x} {a:0{a_digits}x} {b:0{src.digits}x} {c:0{c_digits}x} {result_text} {flags:02x}\n")

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_fp_vectors: cannot write {args.out}: {error}")

    # Report what was generated
    form = args.fmt
    if args.wide:
        form += f" -> {dst.name}" + (" (wide a)" if args.wide_a else "")
    flag_text = " ".join(f"{name}={count}" for name, count in flag_counts.items())
    print(f"gen_fp_vectors: {args.count} {args.op} vectors, {form}, seed {args.seed} -> {args.out}")
    print(f"gen_fp_vectors: per rounding mode {rm_counts}, flags {flag_text}, NaNs canonicalized {nan_fixed}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001, report any failure as a non-zero exit
        print(f"gen_fp_vectors: error: {error}", file=sys.stderr)
        sys.exit(1)
