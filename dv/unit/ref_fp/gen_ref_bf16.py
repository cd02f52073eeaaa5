#!/usr/bin/env python3
# BF16 conversion and widening multiply-add vectors for the reference model
#
# Same line format as dv/tests/gen_fp_vectors.py: "rm a b c result flags" in
# hex. The multiply-add widens both BF16 operands to FP32 first, which is
# exact, and then rounds once in f32_mul_add. Every NaN result is rewritten as
# the canonical NaN of its format.

import argparse
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("gen_ref_bf16: softfloatpy is not installed (pip install softfloatpy)")

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
BF16_QNAN = 0x7FC0
F32_QNAN = 0x7FC00000

# BF16 values that matter: zeros, infinities, NaNs, subnormal and normal limits, one
BF16_SPECIAL = [
    0x0000, 0x7F80, 0x7FC0, 0x7FC1, 0x7F81, 0x7FA0, 0x0001, 0x0002, 0x0040, 0x007F,
    0x0080, 0x0081, 0x00FF, 0x7F7F, 0x7F00, 0x3F80, 0x3F81, 0x3FFF, 0x4000, 0x1F80,
    0x5F80, 0x2000, 0x6000,
]

# FP32 values at the BF16 rounding boundaries: ties, overflow and the subnormal range
F32_SPECIAL = [
    0x00000000, 0x7F800000, 0x7FC00000, 0x7FC00001, 0x7F800001, 0x7FA00000, 0x7F7FFFFF,
    0x7F7F0000, 0x7F7F7FFF, 0x7F7F8000, 0x7F7F8001, 0x7F7EFFFF, 0x7F7E8000, 0x7F000000,
    0x00800000, 0x00800001, 0x0080FFFF, 0x00808000, 0x007FFFFF, 0x007F8000, 0x007F7FFF,
    0x007F8001, 0x00400000, 0x00018000, 0x00010000, 0x00010001, 0x00008000, 0x00008001,
    0x00007FFF, 0x00000001, 0x00017FFF, 0x00028000, 0x3F800000, 0x3F808000, 0x3F818000,
    0x3F808001, 0x3F807FFF, 0x3F80FFFF, 0x3FFFFFFF, 0x4B000001, 0x1F800000, 0x5F800000,
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bf16(bits):
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))


def raw(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical(bits, width):
    exp_w, man_w = (8, 7) if width == 16 else (8, 23)
    exp = (bits >> man_w) & ((1 << exp_w) - 1)
    if exp == (1 << exp_w) - 1 and bits & ((1 << man_w) - 1):
        return BF16_QNAN if width == 16 else F32_QNAN
    return bits


def start(rm):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)


def widen(rm, a):
    start(rm)
    result = raw(sf.bf16_to_f32(bf16(a)))
    return canonical(result, 32), int(sf.get_exception_flags())


def narrow(rm, a):
    start(rm)
    result = raw(sf.f32_to_bf16(f32(a)))
    return canonical(result, 16), int(sf.get_exception_flags())


def multiply_add(rm, a, b, c):
    start(rm)
    product_a = sf.bf16_to_f32(bf16(a))
    product_b = sf.bf16_to_f32(bf16(b))
    result = raw(sf.f32_mul_add(product_a, product_b, f32(c)))
    return canonical(result, 32), int(sf.get_exception_flags())


def bf16_operand(rng):
    """A third special values, a third subnormal or tiny, a third random."""
    sign = rng.getrandbits(1) << 15
    pick = rng.randrange(3)
    if pick == 0:
        return sign | rng.choice(BF16_SPECIAL)
    if pick == 1:
        return sign | rng.randrange(1, 0x200)
    return rng.getrandbits(16)


def f32_operand(rng):
    sign = rng.getrandbits(1) << 31
    pick = rng.randrange(4)
    if pick == 0:
        return sign | rng.choice(F32_SPECIAL)
    if pick == 1:
        return sign | rng.randrange(1, 0x1000000)
    if pick == 2:
        # Mantissa bits below the BF16 LSB near a tie
        return sign | (rng.getrandbits(15) << 16) | rng.choice([0x8000, 0x7FFF, 0x8001, 0xFFFF, 0x0001])
    return rng.getrandbits(32)


def directed(op):
    """Every rounding mode on the boundary values, both signs."""
    cases = []
    if op == "wcvt":
        return [(index % 5, a, 0, 0) for index, a in enumerate(range(0x10000))]
    if op == "ncvt":
        for rm in range(5):
            for value in F32_SPECIAL:
                for sign in (0, 0x80000000):
                    cases.append((rm, sign | value, 0, 0))
        return cases

    # Products of subnormals and limits into zero, tiny, huge and special accumulators
    accumulators = [0x00000000, 0x80000000, 0x00000001, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF,
                    0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x3F800000, 0xBF800000]
    factors = [0x0001, 0x007F, 0x0080, 0x7F7F, 0x3F80, 0x7F80, 0x0000, 0x7FA0, 0xBF81, 0x8001]
    for rm in range(5):
        for a in factors:
            for b in factors:
                for c in accumulators[rm::5] + [0x00000000, 0x3F800000]:
                    cases.append((rm, a, b, c))
    return cases


def main():
    parser = argparse.ArgumentParser(description="Generate BF16 conversion and multiply-add vectors")
    parser.add_argument("--op", required=True, choices=("wcvt", "ncvt", "fma"))
    parser.add_argument("--count", type=int, required=True, help="random vectors after the directed ones")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Widening is checked on every encoding, so it needs no random vectors
    rng = random.Random(args.seed)
    cases = directed(args.op)
    random_count = 0 if args.op == "wcvt" else args.count
    for index in range(random_count):
        rm = index % 5
        if args.op == "ncvt":
            cases.append((rm, f32_operand(rng), 0, 0))
        else:
            cases.append((rm, bf16_operand(rng), bf16_operand(rng), f32_operand(rng)))

    lines = []
    for rm, a, b, c in cases:
        if args.op == "wcvt":
            result, flags = widen(rm, a)
            lines.append(f"{rm:x} {a:04x} 0 0 {result:08x} {flags:02x}\n")
        elif args.op == "ncvt":
            result, flags = narrow(rm, a)
            lines.append(f"{rm:x} {a:08x} 0 0 {result:04x} {flags:02x}\n")
        else:
            result, flags = multiply_add(rm, a, b, c)
            lines.append(f"{rm:x} {a:04x} {b:04x} {c:08x} {result:08x} {flags:02x}\n")

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_ref_bf16: cannot write {args.out}: {error}")
    print(f"gen_ref_bf16: {len(lines)} {args.op} vectors, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001, report any failure as a non-zero exit
        print(f"gen_ref_bf16: error: {error}", file=sys.stderr)
        sys.exit(1)
