#!/usr/bin/env python3
# Integer and fixed-point vectors for the reference model
#
# Each line is "insn sew vxrm carry a b old bits result vxsat" in hex, where
# bits is the width of the result (1 for a mask bit). The element
# is element 0 at vl=1 with vd=v8, vs2=v16, vs1=v24 and the carry in v0.
# Widening and narrowing operands take 2*SEW bits where the V specification
# says so. Expected values follow the formulas of the V specification,
# chapters 11 and 12, and of the vector cryptography specification (Zvbb
# and Zvbc), on unbounded Python integers.

import argparse
import random
import sys

OPIVV, OPMVV, OPIVI, OPIVX, OPMVX = 0, 2, 3, 4, 6


def unsigned(value, bits):
    return value & ((1 << bits) - 1)


def signed(value, bits):
    value = unsigned(value, bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def roundoff(value, shift, vxrm):
    """Right shift of an unbounded integer with the vxrm rounding increment."""
    if shift == 0:
        return value
    lsb = (value >> shift) & 1
    half = (value >> (shift - 1)) & 1
    rest = value & ((1 << (shift - 1)) - 1) != 0
    increment = [half, half and (rest or lsb), 0, (not lsb) and (half or rest)][vxrm]
    return (value >> shift) + int(increment)


def clip(value, low, high):
    if value > high:
        return high, 1
    if value < low:
        return low, 1
    return value, 0


# name: (funct3, funct6, vm, shape, function(a, b, old, carry, sew, vxrm) -> (result, vxsat))
# shape: "s" single width, "m" mask result, "w" widening, "ww" wide vs2, "n" narrowing
def ops():
    table = {}

    def add(name, funct3, funct6, shape, function, vm=1):
        table[name] = (funct3, funct6, vm, shape, function)

    add("vadd", OPIVV, 0b000000, "s", lambda a, b, o, c, n, x: (a + b, 0))
    add("vsub", OPIVV, 0b000010, "s", lambda a, b, o, c, n, x: (a - b, 0))
    add("vrsub", OPIVX, 0b000011, "s", lambda a, b, o, c, n, x: (b - a, 0))
    add("vminu", OPIVV, 0b000100, "s", lambda a, b, o, c, n, x: (min(a, b), 0))
    add("vmin", OPIVV, 0b000101, "s", lambda a, b, o, c, n, x: (min(signed(a, n), signed(b, n)), 0))
    add("vmaxu", OPIVV, 0b000110, "s", lambda a, b, o, c, n, x: (max(a, b), 0))
    add("vmax", OPIVV, 0b000111, "s", lambda a, b, o, c, n, x: (max(signed(a, n), signed(b, n)), 0))
    add("vand", OPIVV, 0b001001, "s", lambda a, b, o, c, n, x: (a & b, 0))
    add("vor", OPIVV, 0b001010, "s", lambda a, b, o, c, n, x: (a | b, 0))
    add("vxor", OPIVV, 0b001011, "s", lambda a, b, o, c, n, x: (a ^ b, 0))
    add("vadc", OPIVV, 0b010000, "s", lambda a, b, o, c, n, x: (a + b + c, 0), vm=0)
    add("vmadc.vvm", OPIVV, 0b010001, "m", lambda a, b, o, c, n, x: ((a + b + c) >> n, 0), vm=0)
    add("vmadc.vv", OPIVV, 0b010001, "m", lambda a, b, o, c, n, x: ((a + b) >> n, 0))
    add("vsbc", OPIVV, 0b010010, "s", lambda a, b, o, c, n, x: (a - b - c, 0), vm=0)
    add("vmsbc.vvm", OPIVV, 0b010011, "m", lambda a, b, o, c, n, x: (int(a - b - c < 0), 0), vm=0)
    add("vmsbc.vv", OPIVV, 0b010011, "m", lambda a, b, o, c, n, x: (int(a - b < 0), 0))
    add("vmseq", OPIVV, 0b011000, "m", lambda a, b, o, c, n, x: (int(a == b), 0))
    add("vmsne", OPIVV, 0b011001, "m", lambda a, b, o, c, n, x: (int(a != b), 0))
    add("vmsltu", OPIVV, 0b011010, "m", lambda a, b, o, c, n, x: (int(a < b), 0))
    add("vmslt", OPIVV, 0b011011, "m", lambda a, b, o, c, n, x: (int(signed(a, n) < signed(b, n)), 0))
    add("vmsleu", OPIVV, 0b011100, "m", lambda a, b, o, c, n, x: (int(a <= b), 0))
    add("vmsle", OPIVV, 0b011101, "m", lambda a, b, o, c, n, x: (int(signed(a, n) <= signed(b, n)), 0))
    add("vmsgtu", OPIVX, 0b011110, "m", lambda a, b, o, c, n, x: (int(a > b), 0))
    add("vmsgt", OPIVX, 0b011111, "m", lambda a, b, o, c, n, x: (int(signed(a, n) > signed(b, n)), 0))
    add("vsaddu", OPIVV, 0b100000, "s", lambda a, b, o, c, n, x: clip(a + b, 0, (1 << n) - 1))
    add("vsadd", OPIVV, 0b100001, "s",
        lambda a, b, o, c, n, x: clip(signed(a, n) + signed(b, n), -(1 << (n - 1)), (1 << (n - 1)) - 1))
    add("vssubu", OPIVV, 0b100010, "s", lambda a, b, o, c, n, x: clip(a - b, 0, (1 << n) - 1))
    add("vssub", OPIVV, 0b100011, "s",
        lambda a, b, o, c, n, x: clip(signed(a, n) - signed(b, n), -(1 << (n - 1)), (1 << (n - 1)) - 1))
    add("vsll", OPIVV, 0b100101, "s", lambda a, b, o, c, n, x: (a << (b % n), 0))
    add("vsmul", OPIVV, 0b100111, "s",
        lambda a, b, o, c, n, x: clip(roundoff(signed(a, n) * signed(b, n), n - 1, x),
                                      -(1 << (n - 1)), (1 << (n - 1)) - 1))
    add("vsrl", OPIVV, 0b101000, "s", lambda a, b, o, c, n, x: (a >> (b % n), 0))
    add("vsra", OPIVV, 0b101001, "s", lambda a, b, o, c, n, x: (signed(a, n) >> (b % n), 0))
    add("vssrl", OPIVV, 0b101010, "s", lambda a, b, o, c, n, x: (roundoff(a, b % n, x), 0))
    add("vssra", OPIVV, 0b101011, "s", lambda a, b, o, c, n, x: (roundoff(signed(a, n), b % n, x), 0))
    add("vnsrl", OPIVV, 0b101100, "n", lambda a, b, o, c, n, x: (a >> (b % (2 * n)), 0))
    add("vnsra", OPIVV, 0b101101, "n", lambda a, b, o, c, n, x: (signed(a, 2 * n) >> (b % (2 * n)), 0))
    add("vnclipu", OPIVV, 0b101110, "n",
        lambda a, b, o, c, n, x: clip(roundoff(a, b % (2 * n), x), 0, (1 << n) - 1))
    add("vnclip", OPIVV, 0b101111, "n",
        lambda a, b, o, c, n, x: clip(roundoff(signed(a, 2 * n), b % (2 * n), x),
                                      -(1 << (n - 1)), (1 << (n - 1)) - 1))
    add("vaaddu", OPMVV, 0b001000, "s", lambda a, b, o, c, n, x: (roundoff(a + b, 1, x), 0))
    add("vaadd", OPMVV, 0b001001, "s", lambda a, b, o, c, n, x: (roundoff(signed(a, n) + signed(b, n), 1, x), 0))
    add("vasubu", OPMVV, 0b001010, "s", lambda a, b, o, c, n, x: (roundoff(a - b, 1, x), 0))
    add("vasub", OPMVV, 0b001011, "s", lambda a, b, o, c, n, x: (roundoff(signed(a, n) - signed(b, n), 1, x), 0))
    add("vdivu", OPMVV, 0b100000, "s", lambda a, b, o, c, n, x: ((a // b) if b else -1, 0))
    add("vdiv", OPMVV, 0b100001, "s", lambda a, b, o, c, n, x: (divide(signed(a, n), signed(b, n), n), 0))
    add("vremu", OPMVV, 0b100010, "s", lambda a, b, o, c, n, x: ((a % b) if b else a, 0))
    add("vrem", OPMVV, 0b100011, "s", lambda a, b, o, c, n, x: (remainder(signed(a, n), signed(b, n)), 0))
    add("vmulhu", OPMVV, 0b100100, "s", lambda a, b, o, c, n, x: ((a * b) >> n, 0))
    add("vmul", OPMVV, 0b100101, "s", lambda a, b, o, c, n, x: (a * b, 0))
    add("vmulhsu", OPMVV, 0b100110, "s", lambda a, b, o, c, n, x: ((signed(a, n) * b) >> n, 0))
    add("vmulh", OPMVV, 0b100111, "s", lambda a, b, o, c, n, x: ((signed(a, n) * signed(b, n)) >> n, 0))
    add("vmadd", OPMVV, 0b101001, "s", lambda a, b, o, c, n, x: (b * o + a, 0))
    add("vnmsub", OPMVV, 0b101011, "s", lambda a, b, o, c, n, x: (a - b * o, 0))
    add("vmacc", OPMVV, 0b101101, "s", lambda a, b, o, c, n, x: (b * a + o, 0))
    add("vnmsac", OPMVV, 0b101111, "s", lambda a, b, o, c, n, x: (o - b * a, 0))
    add("vwaddu", OPMVV, 0b110000, "w", lambda a, b, o, c, n, x: (a + b, 0))
    add("vwadd", OPMVV, 0b110001, "w", lambda a, b, o, c, n, x: (signed(a, n) + signed(b, n), 0))
    add("vwsubu", OPMVV, 0b110010, "w", lambda a, b, o, c, n, x: (a - b, 0))
    add("vwsub", OPMVV, 0b110011, "w", lambda a, b, o, c, n, x: (signed(a, n) - signed(b, n), 0))
    add("vwaddu.w", OPMVV, 0b110100, "ww", lambda a, b, o, c, n, x: (a + b, 0))
    add("vwadd.w", OPMVV, 0b110101, "ww", lambda a, b, o, c, n, x: (a + signed(b, n), 0))
    add("vwsubu.w", OPMVV, 0b110110, "ww", lambda a, b, o, c, n, x: (a - b, 0))
    add("vwsub.w", OPMVV, 0b110111, "ww", lambda a, b, o, c, n, x: (a - signed(b, n), 0))
    add("vwmulu", OPMVV, 0b111000, "w", lambda a, b, o, c, n, x: (a * b, 0))
    add("vwmulsu", OPMVV, 0b111010, "w", lambda a, b, o, c, n, x: (signed(a, n) * b, 0))
    add("vwmul", OPMVV, 0b111011, "w", lambda a, b, o, c, n, x: (signed(a, n) * signed(b, n), 0))
    add("vwmaccu", OPMVV, 0b111100, "w", lambda a, b, o, c, n, x: (o + a * b, 0))
    add("vwmacc", OPMVV, 0b111101, "w", lambda a, b, o, c, n, x: (o + signed(a, n) * signed(b, n), 0))
    add("vwmaccus", OPMVX, 0b111110, "w", lambda a, b, o, c, n, x: (o + b * signed(a, n), 0))
    add("vwmaccsu", OPMVV, 0b111111, "w", lambda a, b, o, c, n, x: (o + signed(b, n) * a, 0))

    # Zvbb and Zvbc, appended so that the draws of the operations above stay the same
    add("vandn.vv", OPIVV, 0b000001, "s", lambda a, b, o, c, n, x: (a & ~b, 0))
    add("vandn.vx", OPIVX, 0b000001, "s", lambda a, b, o, c, n, x: (a & ~b, 0))
    add("vbrev8", OPMVV, 0b010010, "s", lambda a, b, o, c, n, x: (brev8(a, n), 0))
    add("vrev8", OPMVV, 0b010010, "s", lambda a, b, o, c, n, x: (rev8(a, n), 0))
    add("vbrev", OPMVV, 0b010010, "s", lambda a, b, o, c, n, x: (brev(a, n), 0))
    add("vclz", OPMVV, 0b010010, "s", lambda a, b, o, c, n, x: (n - a.bit_length(), 0))
    add("vctz", OPMVV, 0b010010, "s", lambda a, b, o, c, n, x: (ctz(a, n), 0))
    add("vcpop.v", OPMVV, 0b010010, "s", lambda a, b, o, c, n, x: (bin(a).count("1"), 0))
    add("vrol.vv", OPIVV, 0b010101, "s", lambda a, b, o, c, n, x: (rotate(a, b % n, n), 0))
    add("vrol.vx", OPIVX, 0b010101, "s", lambda a, b, o, c, n, x: (rotate(a, b % n, n), 0))
    add("vror.vv", OPIVV, 0b010100, "s", lambda a, b, o, c, n, x: (rotate(a, -(b % n), n), 0))
    add("vror.vx", OPIVX, 0b010100, "s", lambda a, b, o, c, n, x: (rotate(a, -(b % n), n), 0))
    add("vror.vi", OPIVI, 0b010100, "s", lambda a, b, o, c, n, x: (rotate(a, -(b % n), n), 0))
    add("vwsll.vv", OPIVV, 0b110101, "w", lambda a, b, o, c, n, x: (a << (b % (2 * n)), 0))
    add("vwsll.vx", OPIVX, 0b110101, "w", lambda a, b, o, c, n, x: (a << (b % (2 * n)), 0))
    add("vwsll.vi", OPIVI, 0b110101, "w", lambda a, b, o, c, n, x: (a << (b % (2 * n)), 0))
    add("vclmul.vv", OPMVV, 0b001100, "s", lambda a, b, o, c, n, x: (clmul(a, b), 0))
    add("vclmul.vx", OPMVX, 0b001100, "s", lambda a, b, o, c, n, x: (clmul(a, b), 0))
    add("vclmulh.vv", OPMVV, 0b001101, "s", lambda a, b, o, c, n, x: (clmul(a, b) >> n, 0))
    add("vclmulh.vx", OPMVX, 0b001101, "s", lambda a, b, o, c, n, x: (clmul(a, b) >> n, 0))
    return table


# vs1 field of the VXUNARY0 forms
UNARY_CODES = {"vbrev8": 0b01000, "vrev8": 0b01001, "vbrev": 0b01010, "vclz": 0b01100,
               "vctz": 0b01101, "vcpop.v": 0b01110}


def brev(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def brev8(value, bits):
    return int.from_bytes(bytes(int(format(byte, "08b")[::-1], 2)
                                for byte in value.to_bytes(bits // 8, "little")), "little")


def rev8(value, bits):
    return int.from_bytes(value.to_bytes(bits // 8, "little"), "big")


def ctz(value, bits):
    return bits if value == 0 else (value & -value).bit_length() - 1


def rotate(value, left, bits):
    left %= bits
    return ((value << left) | (value >> (bits - left))) & ((1 << bits) - 1)


def clmul(a, b):
    product = 0
    while b:
        low = b & -b
        product ^= a * low
        b ^= low
    return product


def divide(a, b, bits):
    if b == 0:
        return -1
    if a == -(1 << (bits - 1)) and b == -1:
        return a
    quotient = abs(a) // abs(b)
    return quotient if (a < 0) == (b < 0) else -quotient


def remainder(a, b):
    if b == 0:
        return a
    result = abs(a) % abs(b)
    return -result if a < 0 else result


def operand(rng, bits):
    pick = rng.randrange(4)
    if pick == 0:
        return rng.choice([0, 1, 2, (1 << bits) - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1,
                           (1 << (bits - 1)) + 1])
    if pick == 1:
        return rng.getrandbits(rng.randrange(1, bits + 1))
    return rng.getrandbits(bits)


def main():
    parser = argparse.ArgumentParser(description="Generate integer and fixed-point vectors")
    parser.add_argument("--count", type=int, required=True, help="vectors per operation and SEW")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for name, (funct3, funct6, vm, shape, function) in ops().items():
        for sew in (8, 16, 32, 64):
            if shape in ("w", "ww", "n") and sew == 64:
                continue
            if name.startswith("vclmul") and sew != 64:
                continue
            wide = 2 * sew
            vd_bits = wide if shape in ("w", "ww") else sew
            for _ in range(args.count):
                vxrm = rng.randrange(4)
                carry = rng.getrandbits(1)
                a = operand(rng, wide if shape in ("ww", "n") else sew)
                b = operand(rng, sew)
                if shape == "n" and rng.randrange(2):
                    b = rng.randrange(wide)
                old = operand(rng, vd_bits)
                vs1 = 24 if funct3 in (OPIVV, OPMVV) else 5
                field6 = funct6

                # Give the new scalar forms all 64 bits of rs1, and the immediates their range
                if funct3 in (OPIVX, OPMVX) and funct6 in (0b000001, 0b010100, 0b010101, 0b110101,
                                                           0b001100, 0b001101):
                    b = rng.getrandbits(64)
                if funct3 == OPIVI:
                    b = rng.randrange(64 if name == "vror.vi" else 32)
                    vs1 = b & 31
                    field6 = funct6 | (b >> 5)
                if name in UNARY_CODES:
                    vs1 = UNARY_CODES[name]
                operand_b = b
                if name.startswith("vandn.vx"):
                    operand_b = unsigned(b, sew)
                result, vxsat = function(a, operand_b, old, carry, sew, vxrm)
                result = unsigned(result, 1 if shape == "m" else vd_bits)
                insn = (field6 << 26) | (vm << 25) | (16 << 20) | (vs1 << 15) | (funct3 << 12) | (8 << 7) | 0x57
                bits = 1 if shape == "m" else vd_bits
                lines.append(f"{insn:08x} {sew:x} {vxrm:x} {carry:x} {a:x} {b:x} {old:x} {bits:x} {result:x} {vxsat:x}\n")

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_ref_int_vectors: cannot write {args.out}: {error}")
    print(f"gen_ref_int_vectors: {len(lines)} vectors for {len(ops())} operations, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001, report any failure as a non-zero exit
        print(f"gen_ref_int_vectors: error: {error}", file=sys.stderr)
        sys.exit(1)
