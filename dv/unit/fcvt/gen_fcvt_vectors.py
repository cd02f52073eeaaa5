#!/usr/bin/env python3
# Conversion and estimate unit vectors
#
# One line per micro-op, in hex: op sew wide narrow rm a a_hi result flags,
# where flags packs five fflags bits per destination slot, slot 0 lowest.
# Conversions are computed by Berkeley SoftFloat 3 through softfloatpy with
# tininess after rounding. Round to odd is round towards zero with the LSB set
# on inexact results. vfrec7 and vfrsqrt7 come from the model below, written
# from the instruction definitions of the RISC-V V specification.

import argparse
import decimal
import fractions
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("gen_fcvt_vectors: softfloatpy is not installed (pip install softfloatpy)")

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RTZ = 1
FORMATS = {"bf16": (8, 7), "f16": (5, 10), "f32": (8, 23), "f64": (11, 52)}
SF_TYPE = {"bf16": sf.BFloat16, "f16": sf.Float16, "f32": sf.Float32, "f64": sf.Float64}
NV, DZ, OF, UF, NX = 0x10, 0x08, 0x04, 0x02, 0x01

# fpu_op_e codes
OP = {
    "xu_f": 32, "x_f": 33, "rtz_xu_f": 34, "rtz_x_f": 35, "f_xu": 36, "f_x": 37,
    "f_f": 38, "rod_f_f": 39, "rec7": 40, "rsqrt7": 41, "cvt_bf16": 42,
}
EW_CODE = {8: 0, 16: 1, 32: 2, 64: 3}


class Type:
    """An element type, either an FP format or an integer of a width and signedness."""

    def __init__(self, name):
        self.name = name
        self.is_fp = name in FORMATS
        if self.is_fp:
            self.exp_w, self.man_w = FORMATS[name]
            self.width = 1 + self.exp_w + self.man_w
            self.bias = (1 << (self.exp_w - 1)) - 1
            self.exp_max = (1 << self.exp_w) - 1
            self.qnan = (self.exp_max << self.man_w) | (1 << (self.man_w - 1))
        else:
            self.signed = name[0] == "i"
            self.width = int(name[1:])

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_w) | (man & ((1 << self.man_w) - 1))

    def is_nan(self, bits):
        return (bits >> self.man_w) & self.exp_max == self.exp_max and bits & ((1 << self.man_w) - 1)

    def to_sf(self, bits):
        return SF_TYPE[self.name].from_bytes(bits.to_bytes(self.width // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


# Reference conversions

def fp_to_int(src, dst, bits, rm):
    wide = 32 if dst.width <= 32 else 64
    name = f"{src.name}_to_{'i' if dst.signed else 'ui'}{wide}"
    sf.set_exception_flags(0)
    value = getattr(sf, name)(src.to_sf(bits), ROUNDING[rm], True)
    flags = int(sf.get_exception_flags())
    raw = from_sf(value)
    if dst.signed and raw >> (wide - 1):
        raw -= 1 << wide
    if dst.signed:
        low, high = -(1 << (dst.width - 1)), (1 << (dst.width - 1)) - 1
    else:
        low, high = 0, (1 << dst.width) - 1
    if raw > high:
        raw, flags = high, NV
    elif raw < low:
        raw, flags = low, NV
    return raw & ((1 << dst.width) - 1), flags


def int_to_fp(src, dst, bits, rm):
    wide = 32 if src.width <= 32 else 64
    value = bits
    if src.signed and value >> (src.width - 1):
        value -= 1 << src.width
    value &= (1 << wide) - 1
    kind = {(32, True): sf.Int32, (64, True): sf.Int64, (32, False): sf.UInt32, (64, False): sf.UInt64}
    operand = kind[(wide, src.signed)].from_bytes(value.to_bytes(wide // 8, "big"))
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    result = from_sf(getattr(sf, f"{'i' if src.signed else 'ui'}{wide}_to_{dst.name}")(operand))
    return result, int(sf.get_exception_flags())


def fp_to_fp(src, dst, bits, rm, odd):
    sf.set_rounding_mode(ROUNDING[RTZ if odd else rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    result = from_sf(getattr(sf, f"{src.name}_to_{dst.name}")(src.to_sf(bits)))
    flags = int(sf.get_exception_flags())
    if dst.is_nan(result):
        return dst.qnan, flags
    if odd and flags & NX:
        result |= 1
    return result, flags


# Estimate model

def rec7_table():
    """Nearest 7-bit fraction of 1/m at the midpoint m of each significand interval."""
    table = []
    for index in range(128):
        middle = 1 + fractions.Fraction(2 * index + 1, 256)
        scaled = 256 / middle
        table.append(int(scaled + fractions.Fraction(1, 2)) - 128)
    return table


def rsqrt7_table():
    """Nearest 7-bit fraction of 2/sqrt(m), with m in [2, 4) for an even biased exponent."""
    decimal.getcontext().prec = 40
    table = []
    for index in range(128):
        middle = decimal.Decimal(1) + decimal.Decimal(2 * (index & 63) + 1) / 128
        if not index >> 6:
            middle *= 2
        scaled = 256 / middle.sqrt()
        table.append(int(scaled + decimal.Decimal("0.5")) - 128)
    return table


REC7 = rec7_table()
RSQRT7 = rsqrt7_table()


def normalize(fmt, bits):
    exp = (bits >> fmt.man_w) & fmt.exp_max
    frac = bits & ((1 << fmt.man_w) - 1)
    if exp:
        return exp, frac
    leading = fmt.man_w - frac.bit_length()
    return -leading, (frac << (leading + 1)) & ((1 << fmt.man_w) - 1)


def estimate(fmt, bits, rm, square_root):
    sign = bits >> (fmt.width - 1)
    exp = (bits >> fmt.man_w) & fmt.exp_max
    frac = bits & ((1 << fmt.man_w) - 1)
    inf = fmt.pack(sign, fmt.exp_max, 0)
    if exp == fmt.exp_max and frac:
        return fmt.qnan, 0 if frac >> (fmt.man_w - 1) else NV
    if exp == 0 and frac == 0:
        return inf, DZ
    if square_root and sign:
        return fmt.qnan, NV
    if exp == fmt.exp_max:
        return fmt.pack(sign, 0, 0), 0
    norm_exp, norm_frac = normalize(fmt, bits)
    if square_root:
        out = RSQRT7[((norm_exp & 1) << 6) | (norm_frac >> (fmt.man_w - 6))]
        return fmt.pack(0, (3 * fmt.bias - 1 - norm_exp) // 2, out << (fmt.man_w - 7)), 0
    out_exp = 2 * fmt.bias - 1 - norm_exp
    if out_exp > 2 * fmt.bias:
        up = {0: True, 1: False, 2: bool(sign), 3: not sign, 4: True}[rm]
        result = inf if up else fmt.pack(sign, fmt.exp_max - 1, (1 << fmt.man_w) - 1)
        return result, OF | NX
    out_frac = REC7[norm_frac >> (fmt.man_w - 7)] << (fmt.man_w - 7)
    if out_exp <= 0:
        out_frac = (out_frac | (1 << fmt.man_w)) >> (1 - out_exp)
        out_exp = 0
    return fmt.pack(sign, out_exp, out_frac), 0


def check_estimate_examples():
    f32 = Type("f32")
    for square_root, operand, expected in ((False, 0x00718ABC, 0x7E900000), (False, 0x7F765432, 0x00214000),
                                           (True, 0x00718ABC, 0x5F080000), (True, 0x7F765432, 0x1F820000)):
        result, _ = estimate(f32, operand, 0, square_root)
        if result != expected:
            sys.exit(f"gen_fcvt_vectors: estimate model gives {result:#x} for {operand:#x}, not {expected:#x}")


# Operand pools

def low_pattern(rng, count):
    """Bits below a rounding point: exact, half, just above or below half, or random."""
    if count <= 0:
        return 0
    half = 1 << (count - 1)
    return rng.choice([0, half, half | 1 if count > 1 else half, half - 1 if count > 1 else 0,
                       rng.getrandbits(count), 1, (1 << count) - 1])


def fp_specials(fmt, rng):
    sign = rng.getrandbits(1)
    man_mask = (1 << fmt.man_w) - 1
    return rng.choice([
        fmt.pack(sign, 0, 0), fmt.pack(sign, fmt.exp_max, 0), fmt.qnan | (sign << (fmt.width - 1)),
        fmt.pack(sign, fmt.exp_max, 1 << (fmt.man_w - 1) | rng.getrandbits(fmt.man_w - 1)),
        fmt.pack(sign, fmt.exp_max, rng.randrange(1, 1 << (fmt.man_w - 1))),
        fmt.pack(sign, 0, 1), fmt.pack(sign, 0, man_mask), fmt.pack(sign, 1, 0),
        fmt.pack(sign, fmt.exp_max - 1, man_mask), fmt.pack(sign, fmt.bias, 0),
        fmt.pack(sign, fmt.bias - 1, man_mask), fmt.pack(sign, fmt.bias - 1, 0),
    ])


def fp_subnormal(fmt, rng):
    length = rng.randrange(1, fmt.man_w + 1)
    return fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(length) | (1 << (length - 1)))


def fp_with_exponent(fmt, rng, exp, round_point, ones=False):
    """A value of unbiased exponent exp whose bits below round_point fraction bits follow a pattern."""
    biased = min(max(exp + fmt.bias, 0), fmt.exp_max - 1)
    keep = min(max(round_point, 0), fmt.man_w)
    man = rng.getrandbits(fmt.man_w)
    if ones or rng.randrange(4) == 0:
        man |= ((1 << keep) - 1) << (fmt.man_w - keep)
    drop = fmt.man_w - keep
    man = (man >> drop << drop) | low_pattern(rng, drop)
    return fmt.pack(rng.getrandbits(1), biased, man)


def fp_near_integer(fmt, rng, width):
    """A value within one of an integer range limit, with a pattern below the integer point."""
    limits = [1 << (width - 1), (1 << (width - 1)) - 1, (1 << width) - 1, 1 << width, 1, 2]
    limit = rng.choice([value for value in limits if value.bit_length() - 1 <= fmt.bias])
    exp = limit.bit_length() - 1
    drop = fmt.man_w - exp
    sig = (limit << drop) | low_pattern(rng, drop) if drop >= 0 else limit >> -drop
    return fmt.pack(rng.getrandbits(1), exp + fmt.bias, sig)


def fp_operand(rng, src, dst):
    pick = rng.randrange(8)
    if pick == 0:
        return fp_specials(src, rng)
    if pick == 1:
        return rng.getrandbits(src.width)
    if pick == 2:
        return fp_subnormal(src, rng)
    if not dst.is_fp:
        if pick == 3:
            return fp_near_integer(src, rng, dst.width)
        exp = rng.randrange(-2, dst.width + 2)
        return fp_with_exponent(src, rng, exp, exp)
    if dst.width < src.width:
        emin = 1 - dst.bias

        # Place all-ones significands where rounding reaches the minimum normal or overflows
        if pick == 3:
            exp = rng.choice([emin - 1, emin - 1, emin - 2, dst.bias])
            keep = dst.man_w if exp == emin - 1 else dst.man_w - max(emin - exp, 0)
            return fp_with_exponent(src, rng, exp, keep, ones=True)
        exp = rng.choice([rng.randrange(emin - dst.man_w - 3, emin + 2),
                          rng.randrange(dst.bias - 1, dst.bias + 2),
                          rng.randrange(emin, dst.bias + 1)])
        return fp_with_exponent(src, rng, exp, dst.man_w - max(emin - exp, 0))
    return fp_subnormal(src, rng) if pick < 5 else rng.getrandbits(src.width)


def int_operand(rng, src, dst):
    mask = (1 << src.width) - 1
    pick = rng.randrange(6)
    if pick == 0:
        top = 1 << (src.width - 1)
        precision = dst.man_w + 1
        return rng.choice([0, 1, mask, top, top - 1, top + 1, (1 << precision) - 1, 1 << precision,
                           (1 << precision) + 1, ((1 << precision) - 1) << 1 | 1]) & mask
    if pick == 1:
        return rng.getrandbits(src.width)
    length = rng.randrange(1, src.width + 1)
    value = rng.getrandbits(length) | (1 << (length - 1))
    drop = length - (dst.man_w + 1)
    if drop > 0:
        value = (value >> drop << drop) | low_pattern(rng, drop)
    if src.signed and rng.getrandbits(1):
        value = -value
    return value & mask


def estimate_operand(rng, fmt):
    pick = rng.randrange(6)
    if pick == 0:
        return fp_specials(fmt, rng)
    if pick == 1:
        return fp_subnormal(fmt, rng)
    if pick == 2:
        exp = rng.choice([fmt.exp_max - 1, fmt.exp_max - 2, fmt.exp_max - 3, 1, 2])
        return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.man_w))
    return rng.getrandbits(fmt.width)


# Micro-op assembly

def conversion_kinds():
    """Name, op, SEW, wide, narrow, source type, destination type."""
    kinds = []
    float_of = {16: "f16", 32: "f32", 64: "f64"}
    for op, signed in (("xu_f", False), ("x_f", True), ("rtz_xu_f", False), ("rtz_x_f", True)):
        letter = "i" if signed else "u"
        for sew in (16, 32, 64):
            kinds.append((f"{op}_{float_of[sew]}", op, sew, 0, 0, float_of[sew], f"{letter}{sew}"))
        for sew in (16, 32):
            kinds.append((f"w{op}_{float_of[sew]}", op, sew, 1, 0, float_of[sew], f"{letter}{2 * sew}"))
        for sew in (8, 16, 32):
            kinds.append((f"n{op}_{float_of[2 * sew]}", op, sew, 0, 1, float_of[2 * sew], f"{letter}{sew}"))
    for op, letter in (("f_xu", "u"), ("f_x", "i")):
        for sew in (16, 32, 64):
            kinds.append((f"{op}_{letter}{sew}", op, sew, 0, 0, f"{letter}{sew}", float_of[sew]))
        for sew in (8, 16, 32):
            kinds.append((f"w{op}_{letter}{sew}", op, sew, 1, 0, f"{letter}{sew}", float_of[2 * sew]))
        for sew in (16, 32):
            kinds.append((f"n{op}_{letter}{2 * sew}", op, sew, 0, 1, f"{letter}{2 * sew}", float_of[sew]))
    for sew in (16, 32):
        kinds.append((f"wf_f_{float_of[sew]}", "f_f", sew, 1, 0, float_of[sew], float_of[2 * sew]))
        kinds.append((f"nf_f_{float_of[2 * sew]}", "f_f", sew, 0, 1, float_of[2 * sew], float_of[sew]))
        kinds.append((f"nrod_f_f_{float_of[2 * sew]}", "rod_f_f", sew, 0, 1, float_of[2 * sew], float_of[sew]))
    for op in ("rec7", "rsqrt7"):
        for sew in (16, 32, 64):
            kinds.append((f"{op}_{float_of[sew]}", op, sew, 0, 0, float_of[sew], float_of[sew]))
    kinds.append(("wcvtbf16_bf16", "cvt_bf16", 16, 1, 0, "bf16", "f32"))
    kinds.append(("ncvtbf16_f32", "cvt_bf16", 16, 0, 1, "f32", "bf16"))
    return kinds


def bf16_narrowing_operands():
    """FP32 values at the BF16 rounding, overflow and underflow boundaries, and special values."""
    magnitudes = [
        0x00000000, 0x7F800000, 0x7FC00000, 0x7FC00001, 0x7F800001, 0x7F80FFFF, 0x7FA00000,
        0x7F7FFFFF, 0x7F7F7FFF, 0x7F7F8000, 0x7F7F8001, 0x7F7F0000, 0x7F7EFFFF, 0x7F7E8000,
        0x00000001, 0x00007FFF, 0x00008000, 0x00008001, 0x00010000, 0x00018000, 0x00028000,
        0x007F0000, 0x007F7FFF, 0x007F8000, 0x007F8001, 0x007FFFFF, 0x00800000, 0x00808000,
        0x00818000, 0x3F800000, 0x3F800001, 0x3F807FFF, 0x3F808000, 0x3F808001, 0x3F818000,
        0x3F80FFFF, 0x3FFFFFFF, 0x3FFF8000,
    ]
    return [value | sign for value in magnitudes for sign in (0, 0x80000000)]


def element_result(op, src, dst, bits, rm):
    if op in ("rec7", "rsqrt7"):
        return estimate(src, bits, rm, op == "rsqrt7")
    rounding = RTZ if op.startswith("rtz") else rm
    if not src.is_fp:
        return int_to_fp(src, dst, bits, rounding)
    if not dst.is_fp:
        return fp_to_int(src, dst, bits, rounding)
    result, flags = fp_to_fp(src, dst, bits, rounding, op == "rod_f_f")
    return result, flags


def micro_op(rng, kind, index, sources=None, mode=None):
    name, op, sew, wide, narrow, src_name, dst_name = kind
    src, dst = Type(src_name), Type(dst_name)
    slots = 64 // dst.width
    rounds = op in ("xu_f", "x_f", "rec7") or (op in ("f_xu", "f_x") and not wide) or \
        (op in ("f_f", "cvt_bf16") and narrow)

    # Drive reserved modes where the operation ignores the rounding mode
    rm = index % 5 if mode is None else mode
    if mode is None and not rounds and rng.randrange(4) == 0:
        rm = rng.randrange(5, 8)

    if sources is None:
        sources = []
        for _ in range(slots):
            if op in ("rec7", "rsqrt7"):
                sources.append(estimate_operand(rng, src))
            elif src.is_fp:
                sources.append(fp_operand(rng, src, dst))
            else:
                sources.append(int_operand(rng, src, dst))

    # Place sources, with the unused upper half of a widening source word left random
    packed = 0
    for slot, value in enumerate(sources):
        packed |= value << (slot * src.width)
    if wide:
        packed |= rng.getrandbits(32) << 32
    word_a, word_hi = packed & ((1 << 64) - 1), packed >> 64

    result = 0
    flags = 0
    for slot, value in enumerate(sources):
        element, element_flags = element_result(op, src, dst, value, rm if rm < 5 else 0)
        result |= element << (slot * dst.width)
        flags |= element_flags << (5 * slot)
    return f"{OP[op]:02x} {EW_CODE[sew]:x} {wide:x} {narrow:x} {rm:x} {word_a:016x} {word_hi:016x} {result:016x} {flags:010x}\n"


def main():
    parser = argparse.ArgumentParser(description="Generate conversion and estimate unit vectors")
    parser.add_argument("--kind", help="one kind by name, or all kinds when left out")
    parser.add_argument("--list", action="store_true", help="print the kind names")
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--exhaustive", action="store_true",
                        help="every input of an FP16 estimate kind or of BF16 widening")
    parser.add_argument("--directed", action="store_true",
                        help="boundary operands of BF16 narrowing in every rounding mode")
    parser.add_argument("--out")
    args = parser.parse_args()

    kinds = {kind[0]: kind for kind in conversion_kinds()}
    if args.list:
        print("\n".join(kinds))
        return 0
    if args.kind not in kinds or not args.out:
        parser.error("--kind must name a kind (see --list) and --out is needed")
    kind = kinds[args.kind]
    if args.exhaustive and not (kind[1] in ("rec7", "rsqrt7") and kind[2] == 16) and \
            args.kind != "wcvtbf16_bf16":
        parser.error("--exhaustive needs an FP16 estimate kind or wcvtbf16_bf16")
    if args.directed and args.kind != "ncvtbf16_f32":
        parser.error("--directed needs ncvtbf16_f32")
    check_estimate_examples()

    rng = random.Random(args.seed)
    lines = []
    if args.exhaustive and kind[1] == "cvt_bf16":
        for index in range(1 << 15):
            lines.append(micro_op(rng, kind, index, [2 * index, 2 * index + 1]))
    elif args.exhaustive:
        for index in range(1 << 14):
            lines.append(micro_op(rng, kind, index, [4 * index + slot for slot in range(4)]))
    elif args.directed:
        operands = bf16_narrowing_operands()
        for mode in range(5):
            for start in range(0, len(operands), 4):
                group = operands[start:start + 4]
                group += rng.sample(operands, 4 - len(group))
                lines.append(micro_op(rng, kind, len(lines), group, mode))
    else:
        for index in range(args.count):
            lines.append(micro_op(rng, kind, index))
    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_fcvt_vectors: cannot write {args.out}: {error}")
    print(f"gen_fcvt_vectors: {len(lines)} {args.kind} micro-ops, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
