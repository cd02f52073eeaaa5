#!/usr/bin/env python3
# Integer unit vectors from Python integers
#
# Each output line is "op sew wide narrow vxrm masked v0 a a_hi b c result sat"
# in hex, one lane word per line, with the operands placed as the lane port
# places them. The op codes are those of int_op_e.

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
    "ANDN": 44, "BREV": 45, "BREV8": 46, "REV8": 47, "CLZ": 48, "CTZ": 49, "CPOP": 50,
    "ROL": 51, "ROR": 52, "WSLL": 53, "CLMUL": 88, "CLMULH": 89,
}

WIDENING = {"WADD", "WMUL", "WMULU", "WMULSU", "WMACC", "WMACCU", "WMACCSU", "WMACCUS", "WSLL"}
NARROWING = {"NCLIPU", "NCLIP"}
ROUNDING = {"AADDU", "AADD", "ASUBU", "ASUB", "SMUL", "SSRL", "SSRA", "NCLIPU", "NCLIP"}
DIVIDES = {"DIVU", "DIV", "REMU", "REM"}
BIT_MANIPULATION = {"ANDN", "BREV", "BREV8", "REV8", "CLZ", "CTZ", "CPOP", "ROL", "ROR", "WSLL"}
CARRY_LESS = {"CLMUL", "CLMULH"}
AMOUNTS = {"ROL", "ROR", "WSLL"}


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


def reverse_bits(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def carry_less_product(x, y):
    product = 0
    for i in range(x.bit_length()):
        if (x >> i) & 1:
            product ^= y << i
    return product


def bit_element(op, a, b, n):
    """Zvbb and Zvbc results from the instruction descriptions, sources at SEW."""
    mask = (1 << n) - 1
    if op == "ANDN":
        return a & ~b & mask
    if op == "BREV":
        return reverse_bits(a, n)
    if op == "BREV8":
        return sum(reverse_bits((a >> (8 * i)) & 0xFF, 8) << (8 * i) for i in range(n // 8))
    if op == "REV8":
        return int.from_bytes(a.to_bytes(n // 8, "little"), "big")
    if op == "CLZ":
        return n - a.bit_length()
    if op == "CTZ":
        return n if a == 0 else (a & -a).bit_length() - 1
    if op == "CPOP":
        return bin(a).count("1")
    if op == "ROL":
        amount = b % n
        return ((a << amount) | (a >> (n - amount))) & mask
    if op == "ROR":
        amount = b % n
        return ((a >> amount) | (a << (n - amount))) & mask
    if op == "WSLL":
        return (a << (b % (2 * n))) & ((1 << (2 * n)) - 1)
    if op == "CLMUL":
        return carry_less_product(a, b) & mask
    if op == "CLMULH":
        return carry_less_product(a, b) >> 64
    raise ValueError(op)


def pick_bits(rng, bits):
    """An element biased towards zero, all ones, single bits and runs of zeros at either end."""
    mask = (1 << bits) - 1
    shift = rng.randrange(bits)
    choice = rng.randrange(10)
    if choice == 0:
        return 0
    if choice == 1:
        return mask
    if choice == 2:
        return 1 << shift
    if choice == 3:
        return (mask << shift) & mask
    if choice == 4:
        return mask >> shift
    if choice == 5:
        return rng.getrandbits(bits) & (mask << shift) & mask
    if choice == 6:
        return rng.getrandbits(bits) >> shift
    return rng.getrandbits(bits)


def pick_amount(rng, bits, n):
    """A shift or rotate amount at, below and past the element width n."""
    choice = rng.randrange(8)
    if choice == 0:
        return n
    if choice == 1:
        return n - 1
    if choice == 2:
        return (n + rng.randrange(n)) & ((1 << bits) - 1)
    if choice == 3:
        return (1 << bits) - 1
    if choice == 4:
        return 0
    return rng.getrandbits(bits)


def bit_vector(rng, op, sew):
    """One word of a Zvbb or Zvbc operation, in the .vv, .vx or .vi form."""
    n = 8 << sew
    wide = op == "WSLL"
    dest_bits = 2 * n if wide else n
    slots = 64 // dest_bits
    amount_width = 2 * n if wide else n
    form = rng.randrange(3)
    a_elements = [pick_bits(rng, n) for _ in range(slots)]
    if op in AMOUNTS:
        b_elements = [pick_amount(rng, n, amount_width) for _ in range(slots)]
    else:
        b_elements = [pick_bits(rng, n) for _ in range(slots)]
    if form == 1:
        # A scalar replicated at SEW, from a 64-bit register
        scalar = pick_amount(rng, 64, amount_width) if op in AMOUNTS else rng.getrandbits(64)
        b_elements = [scalar & ((1 << n) - 1)] * slots
    elif form == 2 and op in AMOUNTS:
        # A 6-bit immediate for vror.vi, 5 bits for vwsll.vi
        immediate = rng.getrandbits(5 if wide else 6)
        b_elements = [immediate & ((1 << n) - 1)] * slots
    results = [bit_element(op, a_elements[k], b_elements[k], n) for k in range(slots)]
    a = pack(a_elements, n)
    b = pack(b_elements, n)
    masked = rng.randrange(2)
    v0 = rng.getrandbits(8) if masked else 0
    return a, b, pack(results, dest_bits), masked, v0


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
        if op in CARRY_LESS:
            sews = [3]
        modes = range(4) if op in ROUNDING else [None]
        for sew in sews:
            for mode in modes:
                for _ in range(args.count):
                    vxrm = rng.randrange(4) if mode is None else mode
                    masked = v0 = 0
                    if op in BIT_MANIPULATION or op in CARRY_LESS:
                        # The lane masks with byte enables, so v0 must never reach these results
                        a, b, result, masked, v0 = bit_vector(rng, op, sew)
                        a_hi, c, sat = rng.getrandbits(64), rng.getrandbits(64), 0
                    else:
                        a, a_hi, b, c, result, sat = vector(rng, op, sew, vxrm)
                    lines.append(f"{code:x} {sew:x} {int(op in WIDENING):x} {int(op in NARROWING):x} "
                                 f"{vxrm:x} {masked:x} {v0:x} {a:x} {a_hi:x} {b:x} {c:x} "
                                 f"{result:x} {sat:x}\n")
    with open(args.out, "w") as handle:
        handle.writelines(lines)
    print(f"gen_int_vectors: wrote {len(lines)} vectors to {args.out}")


if __name__ == "__main__":
    main()
