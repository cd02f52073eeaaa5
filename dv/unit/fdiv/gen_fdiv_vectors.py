#!/usr/bin/env python3
# Divide and square root vectors for the unit testbench
#
# Every line is one micro-op of the packed lane word, so each f16 line holds four
# elements and each f32 line two. Expected values come from SoftFloat through
# softfloatpy, with tininess after rounding and every NaN written as the RISC-V
# canonical NaN.

import argparse
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests"))
from gen_fp_vectors import ROUNDING, Format, sf  # noqa: E402

OPS = {"div": 0, "rdiv": 1, "sqrt": 2}
FMT_CODES = {"f16": 1, "f32": 2, "f64": 3}
SLOTS = {"f16": 4, "f32": 2, "f64": 1}


def set_mode(rm):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)


def divide(fmt, rm, a, b):
    set_mode(rm)
    value = getattr(sf, f"{fmt.name}_div")(fmt.to_sf(a), fmt.to_sf(b))
    return Format.from_sf(value), int(sf.get_exception_flags())


def root(fmt, rm, a):
    set_mode(rm)
    value = getattr(sf, f"{fmt.name}_sqrt")(fmt.to_sf(a))
    return Format.from_sf(value), int(sf.get_exception_flags())


def multiply(fmt, rm, a, b):
    set_mode(rm)
    value = getattr(sf, f"{fmt.name}_mul")(fmt.to_sf(a), fmt.to_sf(b))
    return Format.from_sf(value), int(sf.get_exception_flags())


def short(fmt, rng, exp):
    """A normal number with at most four significant bits."""
    man = rng.getrandbits(3) << (fmt.man_w - 3)
    return fmt.pack(rng.getrandbits(1), exp, man)


def random_exp(fmt, rng, low, high):
    return min(max(rng.randint(low, high), 1), fmt.exp_max - 1)


def bias(fmt):
    return (1 << (fmt.exp_w - 1)) - 1


def nearest(fmt, value, sign):
    """Round a positive rational in the normal range to the nearest number of the format."""
    exp = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exp > value:
        exp -= 1
    scaled = value / Fraction(2) ** (exp - fmt.man_w)
    man = round(scaled)
    if man >> (fmt.man_w + 1):
        man >>= 1
        exp += 1
    biased = exp + bias(fmt)
    if biased < 1 or biased >= fmt.exp_max:
        return fmt.pack(sign, 1, 0)
    return fmt.pack(sign, biased, man)


def divide_operands(fmt, rng, kind):
    """Dividend and divisor of one element."""
    b0 = bias(fmt)
    if kind == 0:
        return fmt.random(rng), fmt.random(rng)
    if kind == 1:
        a = fmt.specials(rng) if rng.randrange(3) else fmt.random(rng)
        b = fmt.specials(rng) if rng.randrange(3) else fmt.random(rng)
        if rng.randrange(4) == 0:
            b = fmt.pack(rng.getrandbits(1), 0, 0)
        return a, b
    if kind == 2:
        a = fmt.tiny(rng) if rng.randrange(3) else fmt.random(rng)
        b = fmt.tiny(rng) if rng.randrange(3) else fmt.random(rng)
        return a, b
    if kind == 3:
        # Exact quotient: a = q * b with short q and b
        for _ in range(8):
            q = short(fmt, rng, random_exp(fmt, rng, b0 - 8, b0 + 8))
            b = short(fmt, rng, random_exp(fmt, rng, 1, fmt.exp_max - 1))
            a, flags = multiply(fmt, 0, q, b)
            if flags == 0 and not fmt.is_zero(a):
                return a, b
        return fmt.random(rng), fmt.random(rng)
    if kind == 4:
        # Overflow
        a = fmt.pack(rng.getrandbits(1), random_exp(fmt, rng, fmt.exp_max - 4, fmt.exp_max), rng.getrandbits(fmt.man_w))
        b = fmt.pack(rng.getrandbits(1), random_exp(fmt, rng, 1, b0), rng.getrandbits(fmt.man_w))
        if rng.randrange(4) == 0:
            b = fmt.tiny(rng)
        return a, b
    if kind == 5:
        # Subnormal and underflowing quotients
        b = fmt.pack(rng.getrandbits(1), random_exp(fmt, rng, b0, fmt.exp_max - 1), rng.getrandbits(fmt.man_w))
        _, b_exp, _ = fmt.fields(b)
        a_exp = b_exp - b0 + 1 - rng.randint(-2, fmt.man_w + 3)
        if a_exp < 1:
            return fmt.tiny(rng), b
        return fmt.pack(rng.getrandbits(1), a_exp, rng.getrandbits(fmt.man_w)), b
    if kind == 6:
        # Quotients within a few ulps of the smallest normal number
        b = fmt.pack(rng.getrandbits(1), random_exp(fmt, rng, b0 - 3, b0 + 3), rng.getrandbits(fmt.man_w))
        target = fmt.pack(0, 1, 0) + rng.randint(-3, 2)
        a, _ = multiply(fmt, rng.randrange(5), target, b)
        return a, b
    if kind == 7:
        # Quotients as close below the smallest normal number as p-bit operands allow
        b = fmt.pack(rng.getrandbits(1), random_exp(fmt, rng, b0 - 3, b0 + 3), rng.getrandbits(fmt.man_w))
        _, b_exp, b_man = fmt.fields(b)
        b_value = Fraction((1 << fmt.man_w) | b_man, 1 << fmt.man_w) * Fraction(2) ** (b_exp - b0)
        below = Fraction(rng.randrange(1, 64), 32 << (fmt.man_w + 1))
        target = Fraction(2) ** (1 - b0) * (1 - below) * b_value
        return nearest(fmt, target, b >> (fmt.width - 1)), b
    if kind == 8:
        # Quotients near one
        a = fmt.random(rng)
        sign, exp, man = fmt.fields(a)
        if exp in (0, fmt.exp_max):
            return a, fmt.random(rng)
        b = fmt.pack(rng.getrandbits(1), exp, (man + rng.randint(-2, 2)) & fmt.man_mask)
        return a, b
    if kind == 9:
        # Exact subnormal quotients by a power of two, which round ties in every mode
        shift = rng.randint(1, fmt.man_w + 1)
        b_unbiased = rng.randint(shift, fmt.exp_max - 1 - b0)
        b = fmt.pack(rng.getrandbits(1), b_unbiased + b0, 0)
        a = fmt.pack(rng.getrandbits(1), b_unbiased + 1 - shift, rng.getrandbits(fmt.man_w))
        return a, b

    # A signaling NaN next to an ordinary number
    snan = fmt.pack(rng.getrandbits(1), fmt.exp_max, rng.randrange(1, 1 << (fmt.man_w - 1)))
    other = fmt.random(rng)
    return (snan, other) if rng.getrandbits(1) else (other, snan)


def root_operand(fmt, rng, kind):
    if kind == 0:
        return fmt.random(rng) & ~fmt.sign_bit
    if kind == 1:
        return fmt.specials(rng)
    if kind == 2:
        return fmt.tiny(rng) & ~fmt.sign_bit
    if kind == 3:
        # Exact squares
        r = short(fmt, rng, random_exp(fmt, rng, bias(fmt) // 2, bias(fmt) * 3 // 2)) & ~fmt.sign_bit
        square, flags = multiply(fmt, 0, r, r)
        return square if flags == 0 else fmt.random(rng) & ~fmt.sign_bit
    if kind == 4:
        # Within an ulp of a square
        r = fmt.random(rng) & ~fmt.sign_bit
        _, exp, _ = fmt.fields(r)
        if exp in (0, fmt.exp_max):
            return fmt.tiny(rng) & ~fmt.sign_bit
        r = fmt.pack(0, random_exp(fmt, rng, bias(fmt) // 2, bias(fmt) * 3 // 2), fmt.fields(r)[2])
        square, _ = multiply(fmt, rng.randrange(5), r, r)
        return max(square + rng.randint(-1, 1), 0)
    if kind == 5:
        # Negative numbers, zeros and infinities
        return rng.choice([fmt.random(rng) | fmt.sign_bit, fmt.sign_bit, fmt.pack(1, fmt.exp_max, 0),
                           fmt.tiny(rng) | fmt.sign_bit, fmt.pack(0, fmt.exp_max, 0), 0])
    return fmt.pack(rng.getrandbits(1), fmt.exp_max, rng.randrange(1, 1 << (fmt.man_w - 1)))


def element(op, fmt, rng, rm):
    """Return (a, b, result, flags) of one slot, with a and b as the unit sees them."""
    if op == "sqrt":
        a = root_operand(fmt, rng, rng.randrange(7))
        b = fmt.random(rng)
        result, flags = root(fmt, rm, a)
    else:
        dividend, divisor = divide_operands(fmt, rng, rng.randrange(11))
        result, flags = divide(fmt, rm, dividend, divisor)
        a, b = (dividend, divisor) if op == "div" else (divisor, dividend)
    if fmt.is_nan(result):
        result = fmt.qnan
    return a, b, result, flags


def scale_row_divisor(fmt, rng, low):
    """A divisor whose significand lies in [1.875, 1.9375), the last but one prescale row."""
    exp = random_exp(fmt, rng, bias(fmt) - 4, bias(fmt) + 4)
    return fmt.pack(rng.getrandbits(1), exp, (0b1110 << (fmt.man_w - 4)) | low)


def scale_row_ops(fmt, rng):
    """Divide micro-ops whose divisors all fall in one prescale row.

    The f16 ops take every divisor significand of the row against every dividend significand.
    The wider formats take the two ends of the row and random significands between them.
    """
    low_bits = fmt.man_w - 4
    elements = []
    if fmt.name == "f16":
        for low in range(1 << low_bits):
            for man in range(1 << fmt.man_w):
                exp = random_exp(fmt, rng, bias(fmt) - 4, bias(fmt) + 4)
                elements.append((fmt.pack(rng.getrandbits(1), exp, man), scale_row_divisor(fmt, rng, low)))
    else:
        ends = (0, (1 << low_bits) - 1)
        for index in range(4096):
            low = ends[index % 2] if index % 4 < 2 else rng.getrandbits(low_bits)
            man = rng.choice((0, fmt.man_mask, rng.getrandbits(fmt.man_w)))
            exp = random_exp(fmt, rng, bias(fmt) - 4, bias(fmt) + 4)
            elements.append((fmt.pack(rng.getrandbits(1), exp, man), scale_row_divisor(fmt, rng, low)))

    lines = []
    slots = SLOTS[fmt.name]
    for index in range(0, len(elements), slots):
        rm = (index // slots) % 5
        a_word = b_word = result_word = 0
        flags = [0] * 4
        for slot, (dividend, divisor) in enumerate(elements[index:index + slots]):
            result, flags[slot] = divide(fmt, rm, dividend, divisor)
            if fmt.is_nan(result):
                result = fmt.qnan
            a_word |= dividend << (fmt.width * slot)
            b_word |= divisor << (fmt.width * slot)
            result_word |= result << (fmt.width * slot)
        lines.append(f"{OPS['div']} {FMT_CODES[fmt.name]} {rm} {a_word:016x} {b_word:016x} "
                     f"{result_word:016x} {flags[0]:02x} {flags[1]:02x} {flags[2]:02x} {flags[3]:02x}\n")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Generate divide and square root micro-op vectors")
    parser.add_argument("--count", type=int, required=True, help="micro-ops per operation and format")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.count <= 0:
        parser.error("--count must be positive")

    rng = random.Random(args.seed)
    lines = []
    for fmt_name in ("f16", "f32", "f64"):
        fmt = Format(fmt_name)
        for op in OPS:
            flag_counts = [0] * 5
            for index in range(args.count):
                rm = index % 5
                a_word = b_word = result_word = 0
                flags = [0] * 4
                for slot in range(SLOTS[fmt_name]):
                    a, b, result, slot_flags = element(op, fmt, rng, rm)
                    a_word |= a << (fmt.width * slot)
                    b_word |= b << (fmt.width * slot)
                    result_word |= result << (fmt.width * slot)
                    flags[slot] = slot_flags
                    for bit in range(5):
                        flag_counts[bit] += slot_flags >> bit & 1
                lines.append(f"{OPS[op]} {FMT_CODES[fmt_name]} {rm} {a_word:016x} {b_word:016x} "
                             f"{result_word:016x} {flags[0]:02x} {flags[1]:02x} {flags[2]:02x} {flags[3]:02x}\n")
            names = ("nx", "uf", "of", "dz", "nv")
            summary = " ".join(f"{name}={count}" for name, count in zip(names, flag_counts))
            print(f"gen_fdiv_vectors: {args.count} {op} {fmt_name} micro-ops, flags {summary}")

    # Add the divisors of one prescale row, on a generator of their own
    rng = random.Random(args.seed + 1)
    for fmt_name in ("f16", "f32", "f64"):
        row_lines = scale_row_ops(Format(fmt_name), rng)
        lines += row_lines
        print(f"gen_fdiv_vectors: {len(row_lines)} div {fmt_name} micro-ops with divisors in [1.875, 1.9375)")

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_fdiv_vectors: cannot write {args.out}: {error}")
    print(f"gen_fdiv_vectors: {len(lines)} micro-ops, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
