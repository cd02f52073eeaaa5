#!/usr/bin/env python3
# Integer unit vectors from Python integers
#
# Each output line is "op sew wide narrow vxrm a a_hi b c result sat" in hex,
# one lane word per line, with the operands placed as the lane port places
# them. The op codes are those of int_op_e.

import argparse
import random

OP_CODES = {
    "ADD": 0, "SUB": 1, "XOR": 9, "WADD": 28,
    "MUL": 64, "MULH": 65, "MULHU": 66, "MULHSU": 67,
    "MACC": 68, "NMSAC": 69, "MADD": 70, "NMSUB": 71,
    "WMUL": 72, "WMULU": 73, "WMULSU": 74,
    "WMACC": 75, "WMACCU": 76, "WMACCSU": 77, "WMACCUS": 78,
    "DIVU": 80, "DIV": 81, "REMU": 82, "REM": 83,
    "SADDU": 96, "SADD": 97, "SSUBU": 98, "SSUB": 99,
    "AADDU": 100, "AADD": 101, "ASUBU": 102, "ASUB": 103,
    "SMUL": 104, "SSRL": 105, "SSRA": 106, "NCLIPU": 107, "NCLIP": 108,
}

WIDENING = {"WADD", "WMUL", "WMULU", "WMULSU", "WMACC", "WMACCU", "WMACCSU", "WMACCUS"}
NARROWING = {"NCLIPU", "NCLIP"}
ROUNDING = {"AADDU", "AADD", "ASUBU", "ASUB", "SMUL", "SSRL", "SSRA", "NCLIPU", "NCLIP"}
DIVIDES = {"DIVU", "DIV", "REMU", "REM"}


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(value, shift, vxrm):
    """Shift an unbounded integer right with the vxrm increment."""
    if shift == 0:
        return value
    kept = value >> shift
    lsb = kept & 1
    half = (value >> (shift - 1)) & 1
    sticky = (value & ((1 << (shift - 1)) - 1)) != 0
    if vxrm == 0:
        up = half
    elif vxrm == 1:
        up = half and (sticky or lsb)
    elif vxrm == 2:
        up = 0
    else:
        up = (not lsb) and (half or sticky)
    return kept + int(up)


def saturate(value, low, high):
    if value > high:
        return high, 1
    if value < low:
        return low, 1
    return value, 0


def element(op, a, b, o, n, vxrm):
    """One result element and its saturation flag, sources already at their widths."""
    sa, sb, so = to_signed(a, n), to_signed(b, n), to_signed(o, n)
    smin, smax, umax = -(1 << (n - 1)), (1 << (n - 1)) - 1, (1 << n) - 1
    if op == "ADD":
        return a + b, 0
    if op == "SUB":
        return a - b, 0
    if op == "XOR":
        return a ^ b, 0
    if op == "WADD":
        return sa + sb, 0
    if op == "MUL":
        return a * b, 0
    if op == "MULH":
        return (sa * sb) >> n, 0
    if op == "MULHU":
        return (a * b) >> n, 0
    if op == "MULHSU":
        return (sa * b) >> n, 0
    if op == "MACC":
        return a * b + o, 0
    if op == "NMSAC":
        return o - a * b, 0
    if op == "MADD":
        return b * o + a, 0
    if op == "NMSUB":
        return a - b * o, 0
    if op == "WMUL":
        return sa * sb, 0
    if op == "WMULU":
        return a * b, 0
    if op == "WMULSU":
        return sa * b, 0
    if op == "WMACC":
        return o + sa * sb, 0
    if op == "WMACCU":
        return o + a * b, 0
    if op == "WMACCSU":
        return o + sb * a, 0
    if op == "WMACCUS":
        return o + b * sa, 0
    if op == "DIVU":
        return (a // b if b else umax), 0
    if op == "REMU":
        return (a % b if b else a), 0
    if op == "DIV":
        if sb == 0:
            return -1, 0
        if sa == smin and sb == -1:
            return sa, 0
        quotient = abs(sa) // abs(sb)
        return (quotient if (sa < 0) == (sb < 0) else -quotient), 0
    if op == "REM":
        if sb == 0:
            return sa, 0
        if sa == smin and sb == -1:
            return 0, 0
        rest = abs(sa) % abs(sb)
        return (rest if sa >= 0 else -rest), 0
    if op == "SADDU":
        return saturate(a + b, 0, umax)
    if op == "SADD":
        return saturate(sa + sb, smin, smax)
    if op == "SSUBU":
        return saturate(a - b, 0, umax)
    if op == "SSUB":
        return saturate(sa - sb, smin, smax)
    if op == "AADDU":
        return round_shift(a + b, 1, vxrm), 0
    if op == "AADD":
        return round_shift(sa + sb, 1, vxrm), 0
    if op == "ASUBU":
        return round_shift(a - b, 1, vxrm), 0
    if op == "ASUB":
        return round_shift(sa - sb, 1, vxrm), 0
    if op == "SMUL":
        return saturate(round_shift(sa * sb, n - 1, vxrm), smin, smax)
    if op == "SSRL":
        return round_shift(a, b % n, vxrm), 0
    if op == "SSRA":
        return round_shift(sa, b % n, vxrm), 0
    raise ValueError(op)


def narrow_element(op, wide, shift, n, vxrm):
    if op == "NCLIPU":
        return saturate(round_shift(wide, shift % (2 * n), vxrm), 0, (1 << n) - 1)
    value = round_shift(to_signed(wide, 2 * n), shift % (2 * n), vxrm)
    return saturate(value, -(1 << (n - 1)), (1 << (n - 1)) - 1)


def pick(rng, bits, op):
    """An element biased towards the values that saturate, overflow or divide by zero."""
    mask = (1 << bits) - 1
    choice = rng.randrange(16)
    if choice == 0:
        return 0
    if choice == 1:
        return 1
    if choice == 2:
        return mask
    if choice == 3:
        return 1 << (bits - 1)
    if choice == 4:
        return mask >> 1
    if choice == 5:
        return (1 << (bits - 1)) + 1
    if choice == 6:
        return rng.randrange(16)
    if choice == 7:
        return mask - rng.randrange(16)
    if choice == 8 and op in DIVIDES:
        return rng.randrange(1 << rng.randrange(1, bits + 1))
    return rng.getrandbits(bits)


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (bits * index)
    return word


def vector(rng, op, sew, vxrm):
    n = 8 << sew
    wide = op in WIDENING
    narrow = op in NARROWING
    dest_bits = 2 * n if wide else n
    slots = 64 // dest_bits
    a_hi = 0
    sat = 0
    results = []
    replicate = rng.random() < 0.25
    if narrow:
        # Two words of the wide vs2 group and one shift amount per destination slot
        wide_a = [pick(rng, 2 * n, op) for _ in range(64 // n)]
        shifts = [rng.randrange(32) if replicate else pick(rng, n, op) for _ in range(64 // n)]
        if replicate:
            shifts = [shifts[0]] * len(shifts)
        half = 32 // n
        a = pack(wide_a[:half], 2 * n)
        a_hi = pack(wide_a[half:], 2 * n)
        b = pack(shifts, n)
        c = rng.getrandbits(64)
        for k in range(64 // n):
            value, flag = narrow_element(op, wide_a[k], shifts[k], n, vxrm)
            results.append(value)
            sat |= flag << k
        return a, a_hi, b, c, pack(results, n), sat
    a_elements = [pick(rng, n, op) for _ in range(slots)]
    b_elements = [pick(rng, n, op) for _ in range(slots)]
    if replicate:
        b_elements = [b_elements[0]] * slots
    c_elements = [pick(rng, dest_bits, op) for _ in range(slots)]
    if op in DIVIDES and rng.random() < 0.25:
        # Signed overflow in one slot
        slot = rng.randrange(slots)
        a_elements[slot] = 1 << (n - 1)
        b_elements[slot] = (1 << n) - 1
    for k in range(slots):
        value, flag = element(op, a_elements[k], b_elements[k], c_elements[k], n, vxrm)
        results.append(value)
        sat |= flag << k
    a = pack(a_elements, n)
    b = pack(b_elements, n)
    if wide:
        # The port hands over the selected narrow half in the low half of the word
        a &= (1 << 32) - 1
        b &= (1 << 32) - 1
    c = pack(c_elements, dest_bits)
    return a, a_hi, b, c, pack(results, dest_bits), sat


def main():
    parser = argparse.ArgumentParser(description="Integer unit vectors from Python integers")
    parser.add_argument("--count", type=int, default=100, help="words per op, SEW and vxrm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lines = []
    for op, code in OP_CODES.items():
        sews = range(3) if (op in WIDENING or op in NARROWING) else range(4)
        modes = range(4) if op in ROUNDING else [None]
        for sew in sews:
            for mode in modes:
                for _ in range(args.count):
                    vxrm = rng.randrange(4) if mode is None else mode
                    a, a_hi, b, c, result, sat = vector(rng, op, sew, vxrm)
                    lines.append(f"{code:x} {sew:x} {int(op in WIDENING):x} {int(op in NARROWING):x} "
                                 f"{vxrm:x} {a:x} {a_hi:x} {b:x} {c:x} {result:x} {sat:x}\n")
    with open(args.out, "w") as handle:
        handle.writelines(lines)
    print(f"gen_int_vectors: wrote {len(lines)} vectors to {args.out}")


if __name__ == "__main__":
    main()
