#!/usr/bin/env python3
# FP reduction vectors for the reference model
#
# Each case is a header line "insn sew vlmul vl frm vs1 result flags" in hex,
# followed by vl lines "active element". vs2 is v16, vs1 is v8, vd is v24 and
# the mask is v0. The unordered reductions follow the fold and tree order of
# the interface document (section Reduction order), the ordered sums element
# order, all evaluated with softfloat.

import argparse
import random
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("gen_ref_red_vectors: softfloatpy is not installed (pip install softfloatpy)")

FORMATS = {16: (5, 10), 32: (8, 23), 64: (11, 52)}
SF_TYPE = {16: sf.Float16, 32: sf.Float32, 64: sf.Float64}
ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
OPS = {
    "vfredusum": 0b000001,
    "vfredosum": 0b000011,
    "vfredmin": 0b000101,
    "vfredmax": 0b000111,
    "vfwredusum": 0b110001,
    "vfwredosum": 0b110011,
}
NV = 0x10


def to_sf(width, bits):
    return SF_TYPE[width].from_bytes(bits.to_bytes(width // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical_nan(width):
    exp_w, man_w = FORMATS[width]
    return (((1 << exp_w) - 1) << man_w) | (1 << (man_w - 1))


def kind(width, bits):
    exp_w, man_w = FORMATS[width]
    exponent = (bits >> man_w) & ((1 << exp_w) - 1)
    fraction = bits & ((1 << man_w) - 1)
    if exponent == (1 << exp_w) - 1 and fraction:
        return "snan" if not fraction >> (man_w - 1) else "qnan"
    return "num"


class Arith:
    """Operations of one reduction with its flags."""

    def __init__(self, op, width, rm):
        self.op = op
        self.width = width
        self.rm = rm
        self.flags = 0

    def widen(self, bits, src_width):
        if src_width == self.width:
            return bits
        sf.set_exception_flags(0)
        result = from_sf(getattr(sf, f"f{src_width}_to_f{self.width}")(to_sf(src_width, bits)))
        self.flags |= int(sf.get_exception_flags())
        return result

    def add(self, a, b):
        sf.set_rounding_mode(ROUNDING[self.rm])
        sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
        sf.set_exception_flags(0)
        result = from_sf(getattr(sf, f"f{self.width}_add")(to_sf(self.width, a), to_sf(self.width, b)))
        self.flags |= int(sf.get_exception_flags())
        if kind(self.width, result) != "num":
            result = canonical_nan(self.width)
        return result

    def minmax(self, a, b, is_max):
        width = self.width
        if "snan" in (kind(width, a), kind(width, b)):
            self.flags |= NV
        a_nan = kind(width, a) != "num"
        b_nan = kind(width, b) != "num"
        if a_nan and b_nan:
            return canonical_nan(width)
        if a_nan:
            return b
        if b_nan:
            return a
        sign = 1 << (width - 1)
        if (a | b) & ~sign == 0:
            both = a & b if is_max else a | b
            return both
        a_less = getattr(sf, f"f{width}_lt_quiet")(to_sf(width, a), to_sf(width, b))
        return (b if a_less else a) if is_max else (a if a_less else b)

    def apply(self, a, b):
        if self.op == "vfredmin":
            return self.minmax(a, b, False)
        if self.op == "vfredmax":
            return self.minmax(a, b, True)
        return self.add(a, b)


def reduce(op, sew, rm, vs1, elements):
    """Reduce the (active, value) list into the scalar result and flags."""
    wide = op.startswith("vfw")
    width = 2 * sew if wide else sew
    arith = Arith(op, width, rm)
    active = [(i, value) for i, (on, value) in enumerate(elements) if on]
    if not active:
        return vs1, 0

    # Ordered sums run in element order from vs1[0]
    if op.endswith("osum"):
        acc = vs1
        for _, value in active:
            acc = arith.add(acc, arith.widen(value, sew))
        return acc, arith.flags

    # Fold into two accumulator words of every lane, then the tree, then vs1[0]
    slots = 64 // width
    group = 256 // sew
    if op in ("vfredmin", "vfredmax"):
        identity = canonical_nan(width)
    else:
        identity = 0 if rm == 2 else 1 << (width - 1)
    tree = [identity] * (8 * slots)
    for i, value in active:
        within = i % group
        lane = within % 4
        position = within // 4
        if wide:
            word, slot = divmod(position, slots)
        else:
            word, slot = (i // group) % 2, position
        index = (4 * word + lane) * slots + slot
        tree[index] = arith.apply(tree[index], arith.widen(value, sew))
    while len(tree) > 1:
        tree = [arith.apply(tree[2 * j], tree[2 * j + 1]) for j in range(len(tree) // 2)]
    return arith.apply(vs1, tree[0]), arith.flags


def fp_operand(rng, width, nan_rich):
    exp_w, man_w = FORMATS[width]
    exp_max = (1 << exp_w) - 1
    sign = rng.getrandbits(1) << (width - 1)
    pick = rng.randrange(10)
    if nan_rich and pick < 2:
        return sign | (exp_max << man_w) | rng.choice([1 << (man_w - 1), 1, rng.randrange(1, 1 << man_w)])
    if pick < 4:
        one = ((1 << (exp_w - 1)) - 1) << man_w
        return sign | rng.choice([0, exp_max << man_w, 1, (1 << man_w) - 1, 1 << man_w,
                                  ((exp_max - 1) << man_w) | ((1 << man_w) - 1), one, one | 1])
    if pick < 6:
        return sign | rng.randrange(1, 4 << man_w)
    if pick < 8:
        # Values of one magnitude, so cancellation and rounding matter
        return sign | (((1 << (exp_w - 1)) - 1 + rng.randrange(-3, 4)) << man_w) | rng.getrandbits(man_w)
    return rng.getrandbits(width)


def main():
    parser = argparse.ArgumentParser(description="Generate FP reduction vectors")
    parser.add_argument("--count", type=int, required=True, help="cases per operation")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    cases = 0
    for op, funct6 in OPS.items():
        for index in range(args.count):
            sews = [16, 32] if op.startswith("vfw") else [16, 32, 64]
            sew = sews[index % len(sews)]
            lmul_log2 = rng.choice([0, 1, 2, 3]) if sew == 64 else rng.choice([-1, 0, 1, 2, 3])
            vlmax = (512 // sew) << lmul_log2 if lmul_log2 >= 0 else (512 // sew) >> -lmul_log2
            vl = rng.choice([1, 2, 3, 5, vlmax, vlmax - 1, rng.randrange(1, vlmax + 1)])
            vl = max(1, min(vl, vlmax))
            masked = rng.randrange(3) == 0
            rm = index % 5
            nan_rich = rng.randrange(4) == 0
            wide_width = 2 * sew if op.startswith("vfw") else sew
            vs1 = fp_operand(rng, wide_width, nan_rich)
            elements = []
            for _ in range(vl):
                on = (not masked) or rng.randrange(4) != 0
                elements.append((on, fp_operand(rng, sew, nan_rich)))
            if masked and rng.randrange(8) == 0:
                elements = [(False, value) for _, value in elements]
            result, flags = reduce(op, sew, rm, vs1, elements)
            vm = 0 if masked else 1
            insn = (funct6 << 26) | (vm << 25) | (16 << 20) | (8 << 15) | (0b001 << 12) | (24 << 7) | 0x57
            vlmul = lmul_log2 & 7
            lines.append(f"{insn:08x} {sew:x} {vlmul:x} {vl:x} {rm:x} {vs1:x} {result:x} {flags:02x}\n")
            lines.extend(f"{int(on)} {value:x}\n" for on, value in elements)
            cases += 1

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_ref_red_vectors: cannot write {args.out}: {error}")
    print(f"gen_ref_red_vectors: {cases} reduction cases, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001, report any failure as a non-zero exit
        print(f"gen_ref_red_vectors: error: {error}", file=sys.stderr)
        sys.exit(1)
