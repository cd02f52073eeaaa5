#!/usr/bin/env python3
# Multiply, divide, fixed-point and bit-manipulation vectors over whole register groups
#
# Each case is a header line "insn sew vlmul vl vstart vxrm rs1 vxsat" in
# hex, then the initial contents of v0, v8 to v15, v16 to v23 and v24 to v31
# (25 lines), then the expected v8 to v15 (8 lines). A register is one
# 512-bit hex number whose least significant byte is byte 0. vd is v8, vs2
# v16 and vs1 v24, the mask is v0. Element results come from the formulas of
# gen_ref_int_vectors.py, and the masks, vstart, tails and LMUL follow the V
# specification: only active body elements change.

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_ref_int_vectors import (OPIVI, OPIVV, OPIVX, OPMVV, OPMVX, UNARY_CODES, operand,  # noqa: E402
                                 ops, unsigned)

CLASSES = {
    "vsaddu", "vsadd", "vssubu", "vssub", "vsmul", "vssrl", "vssra", "vnclipu", "vnclip",
    "vaaddu", "vaadd", "vasubu", "vasub", "vdivu", "vdiv", "vremu", "vrem", "vmulhu", "vmul",
    "vmulhsu", "vmulh", "vmadd", "vnmsub", "vmacc", "vnmsac", "vwmulu", "vwmulsu", "vwmul",
    "vwmaccu", "vwmacc", "vwmaccus", "vwmaccsu",
}
BIT_CLASSES = {
    "vandn.vv", "vandn.vx", "vbrev8", "vrev8", "vbrev", "vclz", "vctz", "vcpop.v", "vrol.vv",
    "vrol.vx", "vror.vv", "vror.vx", "vror.vi", "vwsll.vv", "vwsll.vx", "vwsll.vi", "vclmul.vv",
    "vclmul.vx", "vclmulh.vv", "vclmulh.vx",
}
VLEN_BYTES = 64


def read_element(regs, base, index, size):
    offset = index * size
    reg, byte = base + offset // VLEN_BYTES, offset % VLEN_BYTES
    return int.from_bytes(bytes(regs[reg][byte:byte + size]), "little")


def write_element(regs, base, index, size, value):
    offset = index * size
    reg, byte = base + offset // VLEN_BYTES, offset % VLEN_BYTES
    regs[reg][byte:byte + size] = unsigned(value, 8 * size).to_bytes(size, "little")


def edge_or_random(rng, bits):
    return operand(rng, bits)


def main():
    parser = argparse.ArgumentParser(description="Generate multiply, divide, fixed-point and bit-manipulation group vectors")
    parser.add_argument("--count", type=int, required=True, help="cases per operation and SEW")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    cases = 0
    for name, (funct3, funct6, _, shape, function) in ops().items():
        if name not in CLASSES and name not in BIT_CLASSES:
            continue
        for sew in (8, 16, 32, 64):
            if shape in ("w", "n") and sew == 64:
                continue
            if name.startswith("vclmul") and sew != 64:
                continue
            for _ in range(args.count):
                # Shape of the instruction
                low = max(-3, {8: -3, 16: -2, 32: -1, 64: 0}[sew])
                high = 2 if shape in ("w", "n") else 3
                lmul_log2 = rng.randrange(low, high + 1)
                vlmax = (VLEN_BYTES * 8 // sew) << lmul_log2 if lmul_log2 >= 0 else \
                    (VLEN_BYTES * 8 // sew) >> -lmul_log2
                vl = rng.choice([vlmax, vlmax - 1, 1, rng.randrange(0, vlmax + 1), rng.randrange(1, vlmax + 1)])
                vstart = 0 if rng.randrange(2) else rng.randrange(0, vl + 2)
                masked = rng.randrange(2) == 0
                vxrm = rng.randrange(4)
                wide = 2 * sew
                vd_size = (wide if shape == "w" else sew) // 8
                vs2_size = (wide if shape == "n" else sew) // 8

                # Register contents: edge values in the operand groups, random old values
                regs = {r: bytearray(rng.getrandbits(8) for _ in range(VLEN_BYTES)) for r in [0] + list(range(8, 32))}
                for i in range(vlmax):
                    if rng.randrange(3) == 0:
                        write_element(regs, 16, i, vs2_size, edge_or_random(rng, 8 * vs2_size))
                    if rng.randrange(3) == 0:
                        write_element(regs, 24, i, sew // 8, edge_or_random(rng, sew))
                rs1 = edge_or_random(rng, sew) if funct3 == OPMVX else 0
                if funct3 == OPMVX and rng.randrange(2):
                    rs1 = rs1 - (1 << sew) if rs1 >> (sew - 1) else rs1
                field6 = funct6
                vs1_field = 24 if funct3 in (OPIVV, OPMVV) else 5

                # Scalar and immediate operands of the bit-manipulation forms
                if name in BIT_CLASSES:
                    if funct3 in (OPIVX, OPMVX):
                        rs1 = rng.getrandbits(64)
                    if funct3 == OPIVI:
                        rs1 = rng.randrange(64 if name == "vror.vi" else 32)
                        vs1_field = rs1 & 31
                        field6 = funct6 | (rs1 >> 5)
                    if name in UNARY_CODES:
                        vs1_field = UNARY_CODES[name]
                scalar = funct3 in (OPIVX, OPMVX, OPIVI)
                initial = {r: bytearray(value) for r, value in regs.items()}

                # Active body elements only
                vxsat = 0
                for i in range(vstart, vl):
                    if masked and not (regs[0][i // 8] >> (i % 8)) & 1:
                        continue
                    a = read_element(initial, 16, i, vs2_size)
                    b = unsigned(rs1, sew) if scalar else read_element(initial, 24, i, sew // 8)
                    old = read_element(initial, 8, i, vd_size)
                    result, saturated = function(a, b, old, 0, sew, vxrm)
                    write_element(regs, 8, i, vd_size, result)
                    vxsat |= saturated

                vm = 0 if masked else 1
                insn = (field6 << 26) | (vm << 25) | (16 << 20) | (vs1_field << 15) | (funct3 << 12) | (8 << 7) | 0x57
                lines.append(f"{insn:08x} {sew:x} {lmul_log2 & 7:x} {vl:x} {vstart:x} {vxrm:x} "
                             f"{unsigned(rs1, 64):x} {vxsat:x}\n")
                for r in [0] + list(range(8, 32)):
                    lines.append(f"{int.from_bytes(bytes(initial[r]), 'little'):x}\n")
                for r in range(8, 16):
                    lines.append(f"{int.from_bytes(bytes(regs[r]), 'little'):x}\n")
                cases += 1

    try:
        with open(args.out, "w", encoding="ascii") as handle:
            handle.writelines(lines)
    except OSError as error:
        sys.exit(f"gen_ref_int_groups: cannot write {args.out}: {error}")
    print(f"gen_ref_int_groups: {cases} group cases, seed {args.seed} -> {args.out}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001, report any failure as a non-zero exit
        print(f"gen_ref_int_groups: error: {error}", file=sys.stderr)
        sys.exit(1)
