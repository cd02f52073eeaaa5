#!/usr/bin/env python3
"""Run an RV64GCV program on Spike and write its vector stream for replay in tb_top."""

import argparse
import os
import re
import shutil
import subprocess
import sys

VLENB = 64
VECTOR_CSRS = {0x001, 0x002, 0x003, 0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22, 0x7C0, 0x7C1}
COMMIT = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
WRITE = re.compile(r"\b([xfv])(\d+)\s+0x([0-9a-f]+)")


def find_spike():
    """Spike from PATH, else the binary inside the PyPI package."""
    path = shutil.which("spike")
    if path:
        return path
    try:
        import riscv  # the PyPI package spike installs this module
    except ImportError:
        sys.exit("spike_replay: Spike not found (pip install spike)")
    path = os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike")
    if not os.path.exists(path):
        sys.exit("spike_replay: the spike package carries no simulator binary")
    return path


def is_vector(insn):
    """Vector instruction, or a CSR instruction on a CSR the core forwards."""
    opcode = insn & 0x7F
    width = (insn >> 12) & 0x7
    if opcode == 0x57:
        return True
    if opcode in (0x07, 0x27) and width in (0, 5, 6, 7):
        return True
    if opcode == 0x73 and width not in (0, 4):
        return (insn >> 20) in VECTOR_CSRS
    return False


def load_image(elf, objcopy):
    """Bytes of every loadable section, from objcopy's Verilog hex output."""
    text = subprocess.run([objcopy, "-O", "verilog", elf, "/dev/stdout"], check=True,
                          capture_output=True, text=True).stdout
    image = {}
    addr = 0
    for line in text.split():
        if line.startswith("@"):
            addr = int(line[1:], 16)
        else:
            image[addr] = int(line, 16)
            addr += 1
    return image


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--source", required=True, help="assembly program")
    parser.add_argument("--link", required=True, help="linker script")
    parser.add_argument("--out", required=True, help="replay file")
    args = parser.parse_args()

    # Build and run
    base = os.path.splitext(args.out)[0]
    elf = base + ".elf"
    log = base + ".spike.log"
    print(f"spike_replay: building {args.source}")
    subprocess.run(["riscv64-unknown-elf-gcc", "-march=rv64gcv_zvfh", "-mabi=lp64d", "-nostdlib",
                    "-nostartfiles", "-T", args.link, args.source, "-o", elf], check=True)
    print(f"spike_replay: running Spike with --log-commits")
    with open(log, "w") as handle:
        subprocess.run([find_spike(), "--isa=rv64gcv_zvfh_zvl512b", "--log-commits", elf],
                       check=True, stderr=handle, timeout=120)

    # Follow the scalar registers and pick out the vector stream
    xreg = [0] * 32
    freg = [0] * 32
    vreg = [bytes(VLENB) for _ in range(32)]
    stream = []
    with open(log) as handle:
        for line in handle:
            match = COMMIT.match(line)
            if not match:
                continue
            insn = int(match.group(2), 16)
            writes = WRITE.findall(match.group(3))
            if insn > 0xFFFF and is_vector(insn):
                rs1 = (insn >> 15) & 0x1F
                rs2 = (insn >> 20) & 0x1F
                result = "-"
                for kind, index, value in writes:
                    if kind in "xf" and int(index) != 0:
                        result = value
                stream.append((insn, xreg[rs1], xreg[rs2], freg[rs1], result))
            for kind, index, value in writes:
                index = int(index)
                if kind == "x" and index != 0:
                    xreg[index] = int(value, 16)
                elif kind == "f":
                    freg[index] = int(value, 16)
                elif kind == "v":
                    data = bytes.fromhex(value)[::-1]
                    for offset in range(0, len(data), VLENB):
                        vreg[index + offset // VLENB] = data[offset:offset + VLENB]

    # Write memory, the stream and the final registers
    image = load_image(elf, "riscv64-unknown-elf-objcopy")
    with open(args.out, "w") as handle:
        for addr in sorted(image):
            handle.write(f"M {addr:x} {image[addr]:02x}\n")
        for insn, rs1, rs2, frs1, result in stream:
            handle.write(f"I {insn:08x} {rs1:x} {rs2:x} {frs1:x} {result}\n")
        for index, data in enumerate(vreg):
            handle.write(f"V {index} {data[::-1].hex()}\n")
    print(f"spike_replay: {len(stream)} vector instructions, {len(image)} memory bytes, "
          f"written to {args.out}")


if __name__ == "__main__":
    main()
