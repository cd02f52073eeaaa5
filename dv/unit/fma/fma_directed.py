#!/usr/bin/env python3
# Directed FMA vectors with expected values from softfloatpy

import argparse
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("fma_directed: softfloatpy is not installed (pip install softfloatpy)")

FORMATS = {"bf16": (8, 7), "f16": (5, 10), "f32": (8, 23), "f64": (11, 52)}
WIDER = {"bf16": "f32", "f16": "f32", "f32": "f64"}
SF_TYPE = {"bf16": sf.BFloat16, "f16": sf.Float16, "f32": sf.Float32, "f64": sf.Float64}
ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RM_RTZ, RM_RDN, RM_RUP = 1, 2, 3


class Format:
    def __init__(self, name):
        self.name = name
        self.exp_w, self.man_w = FORMATS[name]
        self.width = 1 + self.exp_w + self.man_w
        self.bias = (1 << (self.exp_w - 1)) - 1
        self.exp_max = (1 << self.exp_w) - 1
        self.qnan = (self.exp_max << self.man_w) | (1 << (self.man_w - 1))

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_w) | (man & ((1 << self.man_w) - 1))

    def value(self, sign, scale, man):
        """Pack a normal number (1 + man / 2**man_w) * 2**scale."""
        return self.pack(sign, scale + self.bias, man)

    def to_sf(self, bits):
        return SF_TYPE[self.name].from_bytes(bits.to_bytes(self.width // 8, "big"))

    def is_nan(self, bits):
        return (bits >> self.man_w) & self.exp_max == self.exp_max and bits & ((1 << self.man_w) - 1)


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def widen_bf16(bits):
    """Widen a BF16 value to FP32 by appending zeros, which keeps a signaling NaN signaling."""
    return sf.Float32.from_bytes((bits << 16).to_bytes(4, "big"))


def fused(src, dst, rm, a, b, c, op):
    """Return (result, flags) of a*b+c or a*b at dst, with a and b widened exactly."""
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    x, y = src.to_sf(a), src.to_sf(b)
    if src.name == "bf16":
        x, y = widen_bf16(a), widen_bf16(b)
    elif dst is not src:
        widen = getattr(sf, f"{src.name}_to_{dst.name}")
        x, y = widen(x), widen(y)
    sf.set_exception_flags(0)
    if op == "mul":
        value = getattr(sf, f"{dst.name}_mul")(x, y)
    else:
        value = getattr(sf, f"{dst.name}_mul_add")(x, y, dst.to_sf(c))
    result = from_sf(value)
    if dst.is_nan(result):
        result = dst.qnan
    return result, int(sf.get_exception_flags())


def exact_product(src, dst, a, b):
    """Product of a and b at dst and whether it was exact."""
    sf.set_rounding_mode(ROUNDING[0])
    x, y = src.to_sf(a), src.to_sf(b)
    if dst is not src:
        widen = getattr(sf, f"{src.name}_to_{dst.name}")
        x, y = widen(x), widen(y)
    sf.set_exception_flags(0)
    product = from_sf(getattr(sf, f"{dst.name}_mul")(x, y))
    return product, int(sf.get_exception_flags()) == 0


def cases(src, dst, op, rng):
    """Yield (rm, a, b, c) operand sets."""
    sign_bit = 1 << (dst.width - 1)
    emin = 1 - src.bias

    # Exact cancellation to zero in every mode and sign
    if op == "fma":
        for _ in range(12):
            a = src.value(rng.getrandbits(1), rng.randrange(-3, 4), rng.getrandbits(4) << (src.man_w - 4))
            b = src.value(rng.getrandbits(1), rng.randrange(-3, 4), rng.getrandbits(4) << (src.man_w - 4))
            product, exact = exact_product(src, dst, a, b)
            if exact:
                for rm in range(5):
                    yield rm, a, b, product ^ sign_bit

    # Products in and around the subnormal range
    for _ in range(40):
        shift = rng.randrange(0, src.man_w + 3)
        a_scale = rng.randrange(emin, 1 - shift)
        a = src.value(rng.getrandbits(1), a_scale, rng.getrandbits(src.man_w))
        b = src.value(rng.getrandbits(1), emin - a_scale - shift, rng.getrandbits(src.man_w))
        tiny = [0, 1, rng.randrange(1, 1 << dst.man_w)]
        c = dst.pack(rng.getrandbits(1), 0, rng.choice(tiny))
        for rm in range(5):
            yield rm, a, b, c
    for _ in range(20):
        a = src.pack(rng.getrandbits(1), 0, rng.randrange(1, 1 << src.man_w))
        b = src.value(rng.getrandbits(1), rng.randrange(0, src.bias), rng.getrandbits(src.man_w))
        c = dst.pack(rng.getrandbits(1), rng.randrange(0, 3), rng.getrandbits(dst.man_w))
        for rm in range(5):
            yield rm, a, b, c

    # Results just below the smallest normal, where tininess after rounding decides underflow
    all_ones = (1 << src.man_w) - 1
    for low in range(4):
        a = src.value(0, -1, all_ones - low)
        b = src.value(rng.getrandbits(1), emin, 0)
        for c in (0, dst.pack(0, 0, 1), dst.pack(1, 0, 1)):
            for rm in range(5):
                yield rm, a, b, c

    # Narrow subnormals of both operands into a wide accumulator
    if dst is not src:
        for _ in range(40):
            a = src.pack(rng.getrandbits(1), 0, rng.randrange(1, 1 << src.man_w))
            b = src.pack(rng.getrandbits(1), rng.choice([0, 0, 1, src.bias]), rng.randrange(1, 1 << src.man_w))
            product, _ = exact_product(src, dst, a, b)
            pick = rng.randrange(4)
            if pick == 0:
                c = dst.pack(rng.getrandbits(1), 0, rng.randrange(1, 1 << dst.man_w))
            elif pick == 1:
                c = product ^ (sign_bit if rng.getrandbits(1) else 0)
            elif pick == 2:
                c = max((product & ~sign_bit) + rng.randrange(-8, 9), 0)
                c |= rng.getrandbits(1) << (dst.width - 1)
            else:
                c = dst.pack(rng.getrandbits(1), rng.randrange(1, 2 * dst.bias), rng.getrandbits(dst.man_w))
            for rm in range(5):
                yield rm, a, b, c

    # Every alignment distance of the addend, in both directions of the effective operation
    if op == "fma":
        for distance in range(-2 * dst.man_w - 12, 2 * dst.man_w + 14, 2 if dst.man_w > 30 else 1):
            a = src.value(rng.getrandbits(1), rng.randrange(-2, 3), rng.getrandbits(src.man_w))
            b = src.value(rng.getrandbits(1), rng.randrange(-2, 3), rng.getrandbits(src.man_w))
            product, _ = exact_product(src, dst, a, b)
            product_exp = (product >> dst.man_w) & dst.exp_max
            c_exp = min(max(product_exp + distance, 0), dst.exp_max - 1)
            c = dst.pack(rng.getrandbits(1), c_exp, rng.choice([0, (1 << dst.man_w) - 1, rng.getrandbits(dst.man_w)]))
            yield rng.randrange(5), a, b, c

    # Deep cancellation against the rounded product, including unnormalized products
    if op == "fma":
        for _ in range(60):
            if rng.getrandbits(1):
                a = src.pack(rng.getrandbits(1), 0, rng.randrange(1, 1 << src.man_w))
            else:
                a = src.value(rng.getrandbits(1), rng.randrange(-3, 4), rng.getrandbits(src.man_w))
            b = src.value(rng.getrandbits(1), rng.randrange(0, src.bias), rng.getrandbits(src.man_w))
            product, _ = exact_product(src, dst, a, b)
            c = max(product + rng.randrange(-3, 4), 0) ^ sign_bit
            if (c >> dst.man_w) & dst.exp_max == dst.exp_max:
                continue
            for rm in range(5):
                yield rm, a, b, c

    # Overflow in every mode and sign, and products just over the largest finite value
    largest = src.pack(0, src.exp_max - 1, all_ones)
    for sign in (0, 1):
        for b in (src.value(sign, 1, 0), largest | (sign << (src.width - 1)), src.value(sign, 0, 1)):
            for c in (0, dst.pack(1, dst.exp_max - 1, (1 << dst.man_w) - 1), dst.pack(0, dst.bias, 0)):
                for rm in range(5):
                    yield rm, largest, b, c

    if src.name == "bf16":
        yield from bf16_cases(src, dst, rng)


def bf16_cases(src, dst, rng):
    """Yield BF16 special operands, ties and range boundaries of the FP32 sum."""
    # Every pairing of special operands with special accumulators
    a_values = [0x0000, 0x8000, 0x0001, 0x807F, 0x0080, 0x3F80, 0xBFC0, 0x7F7F, 0xFF7F, 0x7F80, 0xFF80,
                0x7FC0, 0xFFC1, 0x7F81, 0xFFA0]
    c_values = [0x00000000, 0x80000000, 0x00000001, 0x80800000, 0x3F800000, 0x7F7FFFFF, 0x7F800000,
                0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00123]
    for a in a_values:
        for b in a_values:
            for c in c_values:
                yield rng.randrange(5), a, b, c

    # Products at a quarter, a half and three quarters of the accumulator's ulp, in every mode
    for _ in range(60):
        c_exp = rng.randrange(40, 2 * dst.bias - 40)
        c = dst.pack(rng.getrandbits(1), c_exp, rng.getrandbits(dst.man_w))
        half_ulp = c_exp - dst.man_w - 1
        a = src.pack(rng.getrandbits(1), half_ulp - dst.bias + src.bias + rng.randrange(-1, 2), 0)
        b = src.value(rng.getrandbits(1), 0, rng.choice([0, 1 << (src.man_w - 1)]))
        for rm in range(5):
            yield rm, a, b, c

    # Sums that round to the largest finite value or overflow
    largest = dst.pack(0, dst.exp_max - 1, (1 << dst.man_w) - 1)
    for sign in (0, 1):
        for b in (0x3F80, 0x3F7F, 0x3F81, 0x3FC0):
            a = src.pack(sign, dst.exp_max - 1 - dst.man_w - 1, 0)
            for rm in range(5):
                yield rm, a, b, largest | (sign << (dst.width - 1))

    # Sums at the smallest normal of the accumulator, where tininess after rounding decides underflow
    smallest = dst.pack(0, 1, 0)
    for low in (0x0001, 0x0003, 0x007F):
        for b in (0x3700, 0x3780, 0x3800, 0xB700):
            for sign in (0, 1):
                for rm in range(5):
                    yield rm, low | (sign << 15), b, smallest | ((sign ^ 1) << (dst.width - 1))


def main():
    parser = argparse.ArgumentParser(description="Write directed FMA vectors")
    parser.add_argument("--op", required=True, choices=("fma", "mul"))
    parser.add_argument("--fmt", required=True, choices=sorted(FORMATS))
    parser.add_argument("--wide", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.fmt == "bf16" and not (args.wide and args.op == "fma"):
        parser.error("bf16 is defined only for the widening fma")

    src = Format(args.fmt)
    dst = Format(WIDER[args.fmt]) if args.wide else src
    rng = random.Random(args.seed)
    lines = []
    for rm, a, b, c in cases(src, dst, args.op, rng):
        if args.op == "mul":
            c = 0
        result, flags = fused(src, dst, rm, a, b, c, args.op)
        lines.append(
            f"{rm:x} {a:0{src.width // 4}x} {b:0{src.width // 4}x} {c:0{dst.width // 4}x} "
            f"{result:0{dst.width // 4}x} {flags:02x}\n"
        )
    with open(args.out, "w", encoding="ascii") as handle:
        handle.writelines(lines)
    form = args.fmt + (f" -> {dst.name}" if args.wide else "")
    print(f"fma_directed: {len(lines)} {args.op} vectors, {form} -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
