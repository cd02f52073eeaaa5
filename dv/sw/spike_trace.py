#!/usr/bin/env python3
"""Run an RV64GCV program on Spike and write its vector trace and memory image."""

import argparse
import re
import subprocess
import sys

# CSRs that the core forwards to the VPU
FORWARDED_CSRS = {0x001, 0x002, 0x003, 0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22,
                  0x7C0, 0x7C1}
COMMIT = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
VECTOR_CONFIG = re.compile(r"^(e\d+|mf?\d+|l\d+)$")
CSR_NAME = re.compile(r"^c(\d+)_\w+$")
MAX_INSTRUCTIONS = 200000
ISA = "rv64gcv_zvfh_zvfbfmin_zvfbfwma_zvbb_zvbc_zvkg_zvkned_zvknhb_zvksed_zvksh_zvkt_zvl512b"


def is_vector(insn):
    """OP-V, OP-VE, a vector access, or a CSR instruction on a forwarded CSR."""
    if insn & 0x3 != 0x3:
        return False
    opcode = insn & 0x7F
    width = (insn >> 12) & 0x7
    if opcode in (0x57, 0x77):
        return True
    if opcode in (0x07, 0x27) and width in (0, 5, 6, 7):
        return True
    if opcode == 0x73 and width not in (0, 4):
        return (insn >> 20) in FORWARDED_CSRS
    return False


def parse_writes(text):
    """Register, CSR and memory effects of one commit line."""
    tokens = text.split()
    writes = {"x": [], "f": [], "v": [], "csr": [], "mem": []}
    position = 0
    while position < len(tokens):
        token = tokens[position]
        if VECTOR_CONFIG.match(token):
            position += 1
        elif token == "mem":
            address = int(tokens[position + 1], 16)
            position += 2
            if position < len(tokens) and tokens[position].startswith("0x"):
                digits = tokens[position][2:]
                writes["mem"].append((address, len(digits) // 2, int(digits, 16)))
                position += 1
        elif CSR_NAME.match(token):
            writes["csr"].append((int(CSR_NAME.match(token).group(1)), int(tokens[position + 1], 16)))
            position += 2
        elif token[0] in "xfv" and token[1:].isdigit():
            writes[token[0]].append((int(token[1:]), int(tokens[position + 1], 16)))
            position += 2
        else:
            raise ValueError(f"unexpected token '{token}' in '{text.strip()}'")
    return writes


def symbol(elf, name, nm):
    """Address of one symbol of the program."""
    for line in subprocess.run([nm, elf], check=True, capture_output=True,
                               text=True).stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    raise ValueError(f"{elf} has no symbol {name}")


def load_image(elf, objcopy):
    """Bytes of every loadable section, from objcopy's Verilog hex output."""
    text = subprocess.run([objcopy, "-O", "verilog", elf, "/dev/stdout"], check=True,
                          capture_output=True, text=True).stdout
    image = {}
    address = 0
    for word in text.split():
        if word.startswith("@"):
            address = int(word[1:], 16)
        else:
            image[address] = int(word, 16)
            address += 1
    return image


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spike", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--objcopy", default="riscv64-unknown-elf-objcopy")
    parser.add_argument("--out", required=True, help="trace file for the testbenches")
    args = parser.parse_args()

    # Run the program
    log_path = args.out + ".spike.log"
    with open(log_path, "w") as log:
        result = subprocess.run([args.spike, f"--isa={ISA}", "--log-commits",
                                 f"--instructions={MAX_INSTRUCTIONS}", args.elf],
                                stdout=subprocess.DEVNULL, stderr=log, timeout=60)
    if result.returncode != 0:
        print(f"spike_trace: Spike exited with {result.returncode} on {args.elf}")
        return 1

    # Follow the scalar registers and keep the vector stream with its operands
    tohost = symbol(args.elf, "tohost", args.objcopy.replace("objcopy", "nm"))
    exit_code = 0
    xreg = [0] * 32
    freg = [0] * 32
    vreg = [0] * 32
    stored = {}
    records = []
    exited = False
    with open(log_path) as log:
        for line in log:
            match = COMMIT.match(line)
            if not match:
                continue
            insn = int(match.group(2), 16)
            writes = parse_writes(match.group(3))
            for address, _, value in writes["mem"]:
                if address == tohost:
                    exited = True
                    exit_code = value >> 1
            if is_vector(insn):
                rs1 = xreg[(insn >> 15) & 0x1F]
                rs2 = xreg[(insn >> 20) & 0x1F]
                frs1 = freg[(insn >> 15) & 0x1F]
                records.append((insn, rs1, rs2, frs1, writes))
                for address, size, value in writes["mem"]:
                    for offset in range(size):
                        stored[address + offset] = (value >> (8 * offset)) & 0xFF
                for number, value in writes["v"]:
                    vreg[number] = value
            for number, value in writes["x"]:
                if number:
                    xreg[number] = value
            for number, value in writes["f"]:
                freg[number] = value
            if exited:
                break
    if not exited:
        print(f"spike_trace: {args.elf} did not reach its exit store")
        return 1
    if exit_code:
        print(f"spike_trace: {args.elf} exited with code {exit_code}")
        return 1

    # Trace records, then the memory image, the final registers and the stored bytes
    image = load_image(args.elf, args.objcopy)
    with open(args.out, "w") as out:
        for insn, rs1, rs2, frs1, writes in records:
            scalar_kind, scalar = 0, 0
            if writes["x"]:
                scalar_kind, scalar = 1, writes["x"][0][1]
            elif writes["f"]:
                scalar_kind, scalar = 2, writes["f"][0][1]
            out.write(f"I {insn:08x} {rs1:x} {rs2:x} {frs1:x} {scalar_kind} {scalar:x} "
                      f"{len(writes['v'])} {len(writes['csr'])}\n")
            for number, value in writes["v"]:
                out.write(f"V {number} {value:0128x}\n")
            for number, value in writes["csr"]:
                out.write(f"C {number:x} {value:x}\n")
        for address in sorted(image):
            out.write(f"M {address:x} {image[address]:02x}\n")
        for number in range(32):
            out.write(f"R {number} {vreg[number]:0128x}\n")
        for address in sorted(stored):
            out.write(f"S {address:x} {stored[address]:02x}\n")
        out.write("E\n")
    print(f"spike_trace: {len(records)} vector instructions, {len(image)} image bytes, "
          f"{len(stored)} stored bytes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
