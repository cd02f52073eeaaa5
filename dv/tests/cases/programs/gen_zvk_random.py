#!/usr/bin/env python3
# Random vector crypto program for the Spike comparison
#
# Writes zvk_random.S beside this script. Run it again after a change and commit both files.

import argparse
import os
import random
import sys

VLEN_BYTES = 64
DATA_BYTES = 8192
ROUND_VALUES = 32

# Shapes as (SEW, log2 LMUL): SEW 32 from LMUL 1/2, SEW 64 (SHA-512) from LMUL 1
SHAPES = [(32, -1), (32, 0), (32, 1), (32, 2), (32, 3), (64, 0), (64, 1), (64, 2), (64, 3)]

# Element-group instructions: operand kind, EGS, SEWs and the reserved overlaps
#   vv: vd, vs2 group        vs: vd group, vs2 one register
#   vvv: vd, vs2, vs1 groups vi: vd, vs2 group and a round number
#   vd_reads: vd is also a source
#   apart: sources whose group must not overlap vd
KINDS = {
    "vaesef.vv": dict(form="vv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vaesem.vv": dict(form="vv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vaesdf.vv": dict(form="vv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vaesdm.vv": dict(form="vv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vaesef.vs": dict(form="vs", egs=4, sews=(32,), vd_reads=True, apart=("vs2",)),
    "vaesem.vs": dict(form="vs", egs=4, sews=(32,), vd_reads=True, apart=("vs2",)),
    "vaesdf.vs": dict(form="vs", egs=4, sews=(32,), vd_reads=True, apart=("vs2",)),
    "vaesdm.vs": dict(form="vs", egs=4, sews=(32,), vd_reads=True, apart=("vs2",)),
    "vaesz.vs": dict(form="vs", egs=4, sews=(32,), vd_reads=True, apart=("vs2",)),
    "vaeskf1.vi": dict(form="vi", egs=4, sews=(32,), vd_reads=False, apart=()),
    "vaeskf2.vi": dict(form="vi", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vsha2ms.vv": dict(form="vvv", egs=4, sews=(32, 64), vd_reads=True, apart=("vs2", "vs1")),
    "vsha2ch.vv": dict(form="vvv", egs=4, sews=(32, 64), vd_reads=True, apart=("vs2", "vs1")),
    "vsha2cl.vv": dict(form="vvv", egs=4, sews=(32, 64), vd_reads=True, apart=("vs2", "vs1")),
    "vghsh.vv": dict(form="vvv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vgmul.vv": dict(form="vv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vsm4k.vi": dict(form="vi", egs=4, sews=(32,), vd_reads=False, apart=()),
    "vsm4r.vv": dict(form="vv", egs=4, sews=(32,), vd_reads=True, apart=()),
    "vsm4r.vs": dict(form="vs", egs=4, sews=(32,), vd_reads=True, apart=("vs2",)),
    "vsm3me.vv": dict(form="vvv", egs=8, sews=(32,), vd_reads=False, apart=("vs2",)),
    "vsm3c.vi": dict(form="vi", egs=8, sews=(32,), vd_reads=True, apart=("vs2",)),
}
ROUND_KINDS = ("vaeskf1.vi", "vaeskf2.vi", "vsm4k.vi", "vsm3c.vi")
ZVBB_OPS = ("vrev8.v", "vbrev8.v", "vror.vi", "vandn.vv", "vrol.vv")


def lmul_name(lmul):
    return f"m{1 << lmul}" if lmul >= 0 else f"mf{1 << -lmul}"


def group_regs(lmul):
    return 1 << lmul if lmul > 0 else 1


def overlaps(base_a, count_a, base_b, count_b):
    return base_a < base_b + count_b and base_b < base_a + count_a


def edge_word(rng):
    pick = rng.randrange(10)
    if pick == 0:
        return 0
    if pick == 1:
        return (1 << 64) - 1
    if pick == 2:
        return 1 << rng.randrange(64)
    return rng.getrandbits(64)


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.pending = []
        self.stored_bytes = 0
        self.counts = {name: 0 for name in KINDS}
        self.rounds = {name: set() for name in ROUND_KINDS}
        self.round_decks = {name: [] for name in ROUND_KINDS}
        self.reshuffles = 0
        self.key_loads = 0
        self.unaligned_keys = 0
        self.same_register = 0
        self.zvbb = 0
        self.chained = 0
        self.last_result = None
        self.vtype = ""

    def emit(self, text):
        self.lines.append(f"  {text}")

    def comment(self, text):
        self.lines.append("")
        self.lines.append(f"  # {text}")

    def data_address(self, register, size, align):
        offset = self.rng.randrange(0, DATA_BYTES - size, align)
        self.emit(f"li {register}, {offset}")
        self.emit(f"add {register}, t2, {register}")

    def set_vtype(self, text):
        if text != self.vtype:
            self.emit(f"vsetvli t1, t0, {text}")
            self.vtype = text

    # Result stores

    def store(self, base, count, sew, unit_stride):
        if unit_stride:
            self.emit(f"vse{sew}.v v{base}, (a6)")
        else:
            self.emit(f"vs{count}r.v v{base}, (a6)")
        self.emit(f"addi a6, a6, {count * VLEN_BYTES}")
        self.stored_bytes += count * VLEN_BYTES

    def flush(self, base=None, count=None):
        """Store pending results, all of them or those that overlap one group."""
        keep = []
        for entry in self.pending:
            pending_base, pending_count, sew, lmul_regs, vl = entry
            if base is not None and not overlaps(base, count, pending_base, pending_count):
                keep.append(entry)
                continue
            unit_stride = (vl > 0 and sew == self.sew and lmul_regs == self.regs
                           and self.rng.randrange(6) == 0)
            self.store(pending_base, pending_count, sew, unit_stride)
        self.pending = keep

    def written(self, base, count):
        self.pending.append((base, count, self.sew, self.regs, self.vl))

    def overwrite(self, base, count):
        """Store what a group holds before an instruction writes it."""
        self.flush(base, count)

    # Register choice

    def group(self, exclude=()):
        while True:
            base = self.rng.randrange(32 // self.regs) * self.regs
            if all(not overlaps(base, self.regs, other, size) for other, size in exclude):
                return base

    def single(self, exclude=()):
        while True:
            reg = self.rng.randrange(32)
            if all(not overlaps(reg, 1, other, size) for other, size in exclude):
                return reg

    # Source layouts

    def relayout(self, base, count, is_key, is_vd):
        """Rewrite a source at another EEW just before it is read, so that a reshuffle runs."""
        self.reshuffles += 1
        self.overwrite(base, count)
        widths = [width for width in (8, 16, 32, 64) if width != self.sew]
        pick = self.rng.randrange(4)

        # Reload a key or vd by whole-register load, because a computed vd would be lost unstored
        if pick <= 1 or is_key or is_vd:
            eew = self.rng.choice(widths) if pick else 8
            self.data_address("t5", count * VLEN_BYTES, 8)
            self.emit(f"vl{count}re{eew}.v v{base}, (t5)")
            if is_key:
                self.key_loads += 1
            return

        # Load or compute the source at another SEW that LMUL allows
        if self.lmul < 0:
            widths = [width for width in widths if width <= 32]
        width = self.rng.choice(widths)
        lmul = lmul_name(self.lmul)
        if pick == 2:
            self.emit(f"vsetvli t1, zero, e{width}, {lmul}, tu, mu")
            self.data_address("t5", count * VLEN_BYTES, 8)
            self.emit(f"vle{width}.v v{base}, (t5)")
        else:
            other = self.group(exclude=((base, count),))
            self.emit(f"vsetvli t1, zero, e{width}, {lmul}, tu, mu")
            choice = self.rng.randrange(3)
            if choice == 0 and width == 64:
                self.emit(f"vclmul.vv v{base}, v{base}, v{other}")
            elif choice == 1:
                self.emit(f"vror.vi v{base}, v{base}, {self.rng.randrange(width)}")
            else:
                self.emit(f"{'vbrev8.v' if width == 8 else 'vrev8.v'} v{base}, v{base}")
            self.zvbb += 1
            self.pending.append((base, count, width, self.regs, 0))
        self.vtype = ""
        self.set_vtype(self.block_vtype)

    # Instructions

    def round_value(self, name):
        deck = self.round_decks[name]
        if not deck:
            deck.extend(range(ROUND_VALUES))
            self.rng.shuffle(deck)
        value = deck.pop()
        self.rounds[name].add(value)
        return value

    def crypto(self, name):
        kind = KINDS[name]
        regs = self.regs
        form = kind["form"]
        vs1 = None
        same = self.rng.randrange(3) == 0

        # Draw registers, with vd equal to a source where that is legal
        if form == "vs":
            vd = self.group()
            vs2 = self.single(exclude=((vd, regs),))
        elif form == "vvv":
            vd = self.group()
            vs2 = self.group(exclude=((vd, regs),) if "vs2" in kind["apart"] else ())
            vs1 = self.group(exclude=((vd, regs),) if "vs1" in kind["apart"] else ())
            if same and "vs1" not in kind["apart"]:
                vs1 = vd
            elif same and "vs2" not in kind["apart"]:
                vs2 = vd
            elif self.rng.randrange(4) == 0 and not overlaps(vs1, regs, vd, regs):
                vs2 = vs1
        else:
            vd = self.group()
            vs2 = self.group(exclude=((vd, regs),) if "vs2" in kind["apart"] else ())
            if same and "vs2" not in kind["apart"]:
                vs2 = vd

        # Read the previous result in a third of the instructions, so that the two chain
        last = self.last_result
        if last is not None and self.rng.randrange(3) == 0:
            if form == "vs":
                key = last + self.rng.randrange(regs)
                if not overlaps(key, 1, vd, regs):
                    vs2 = key
                    self.chained += 1
            else:
                slots = ["vs2"] + (["vs1"] if vs1 is not None else [])
                slot = self.rng.choice(slots)
                if slot not in kind["apart"] or last != vd:
                    if slot == "vs2":
                        vs2 = last
                    else:
                        vs1 = last
                    self.chained += 1
        if vd in (vs2, vs1):
            self.same_register += 1
        if form == "vs" and vs2 % regs:
            self.unaligned_keys += 1

        # Store the old value of vd, then give one source another layout
        self.overwrite(vd, regs)
        if self.rng.randrange(3) == 0:
            sources = [(vs2, 1 if form == "vs" else regs, form == "vs", vs2 == vd)]
            if vs1 is not None:
                sources.append((vs1, regs, False, vs1 == vd))
            if kind["vd_reads"]:
                sources.append((vd, regs, False, True))
            self.relayout(*self.rng.choice(sources))

        if form == "vi":
            self.emit(f"{name} v{vd}, v{vs2}, {self.round_value(name)}")
        elif form == "vvv":
            self.emit(f"{name} v{vd}, v{vs2}, v{vs1}")
        else:
            self.emit(f"{name} v{vd}, v{vs2}")
        self.counts[name] += 1
        self.written(vd, regs)
        self.last_result = vd

    def bitmanip(self):
        op = self.rng.choice(ZVBB_OPS)
        vd = self.group()
        vs2 = self.group()
        self.overwrite(vd, self.regs)
        if op == "vror.vi":
            self.emit(f"{op} v{vd}, v{vs2}, {self.rng.randrange(32)}")
        elif op in ("vandn.vv", "vrol.vv"):
            self.emit(f"{op} v{vd}, v{vs2}, v{self.group()}")
        else:
            self.emit(f"{op} v{vd}, v{vs2}")
        self.zvbb += 1
        self.written(vd, self.regs)

    # Blocks

    def fill(self):
        """Load every register with fresh data, each group at a random EEW."""
        for base in range(0, 32, 8):
            eew = self.rng.choice((8, 16, 32, 64))
            self.data_address("t5", 8 * VLEN_BYTES, 8)
            self.emit(f"vl8re{eew}.v v{base}, (t5)")

    def block(self, sew, lmul, vl, policy, count):
        self.sew, self.lmul, self.regs, self.vl = sew, lmul, group_regs(lmul), vl
        self.block_vtype = f"e{sew}, {lmul_name(lmul)}, {policy}"
        self.comment(f"e{sew} {lmul_name(lmul)} vl {vl} {policy.split(',')[0]}")
        self.last_result = None
        self.fill()
        self.emit(f"li t0, {vl}")
        self.vtype = ""
        self.set_vtype(self.block_vtype)

        # Draw every legal instruction once, round numbers three more times, then random ones
        names = [name for name, kind in KINDS.items()
                 if sew in kind["sews"] and vl % kind["egs"] == 0]
        deck = list(names)
        if vl > 0:
            deck += [name for name in ROUND_KINDS if name in names] * 3
            while len(deck) < count:
                deck.append(self.rng.choice(names))
        self.rng.shuffle(deck)
        for name in deck:
            self.crypto(name)
            if vl > 0 and policy.startswith("tu") and self.rng.randrange(8) == 0:
                self.bitmanip()
            if self.rng.randrange(6) == 0:
                self.flush()
        self.flush()

    def key_then_round(self):
        """Load the key with vl1re8.v and read it in the next instruction, at LMUL 4 and 8."""
        for lmul in (2, 3):
            self.sew, self.lmul, self.regs, self.vl = 32, lmul, group_regs(lmul), 16 << lmul
            self.block_vtype = f"e32, {lmul_name(lmul)}, tu, mu"
            self.comment(f"Key loaded by vl1re8.v just before the round, e32 {lmul_name(lmul)}")
            self.fill()
            self.emit(f"li t0, {self.vl}")
            self.vtype = ""
            self.set_vtype(self.block_vtype)
            for name in ("vaesz.vs", "vaesem.vs", "vaesdm.vs", "vaesef.vs", "vaesdf.vs",
                         "vsm4r.vs"):
                vd = 16
                key = self.rng.choice([reg for reg in range(32)
                                       if not overlaps(reg, 1, vd, self.regs) and reg % self.regs])
                self.overwrite(vd, self.regs)
                self.data_address("t5", VLEN_BYTES, 8)
                self.emit(f"vl1re8.v v{key}, (t5)")
                self.emit(f"{name} v{vd}, v{key}")
                self.key_loads += 1
                self.unaligned_keys += 1
                self.counts[name] += 1
                self.written(vd, self.regs)
            self.flush()


def vl_choices(rng, sew, lmul):
    vlmax = (512 // sew) << lmul if lmul >= 0 else (512 // sew) >> -lmul
    choices = [vlmax]
    if vlmax >= 24:
        choices.append(8 * rng.randrange(1, vlmax // 8))
    if vlmax >= 8:
        choices.append(8 * rng.randrange(vlmax // 8) + 4)
    choices.append(0)
    return choices


def build(seed, count):
    rng = random.Random(seed)
    program = Program(rng)
    program.lines += [
        "# Vector crypto element-group instructions in random streams",
        f"# Generated by gen_zvk_random.py --seed {seed} --count {count}. Edit the generator, then",
        "# run it again, instead of editing this file.",
        "",
        "  .section .text",
        "  .globl main",
        "main:",
        "  la t2, data",
        "  la a6, results",
    ]
    blocks = 0
    for sew, lmul in SHAPES:
        for vl in vl_choices(rng, sew, lmul):
            # Run the vl that is not a multiple of 8 with ta, ma at SEW 32
            policy = "ta, ma" if vl % 8 == 4 and sew == 32 else "tu, mu"
            program.block(sew, lmul, vl, policy, count if sew == 32 else count // 3)
            blocks += 1
    program.key_then_round()

    program.lines += ["", "  li a0, 0", "  ret", "", "  .section .data", "  .align 6", "data:"]
    for _ in range(DATA_BYTES // 8):
        program.lines.append(f"  .dword {edge_word(rng):#018x}")
    program.lines += ["", "  .section .bss", "  .align 6", "results:",
                      f"  .space {program.stored_bytes}"]

    missing = [f"{name} {sorted(set(range(ROUND_VALUES)) - values)}"
               for name, values in program.rounds.items() if len(values) < ROUND_VALUES]
    if missing or not all(program.counts.values()):
        raise SystemExit(f"gen_zvk_random: not every instruction or round number drawn: {missing}")
    return "\n".join(program.lines) + "\n", program, blocks


def main():
    parser = argparse.ArgumentParser(description="Generate the random vector crypto program")
    parser.add_argument("--seed", type=int, default=2028)
    parser.add_argument("--count", type=int, default=30, help="instructions per SEW 32 block")
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                      "zvk_random.S"))
    args = parser.parse_args()
    text, program, blocks = build(args.seed, args.count)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(text)
    total = sum(program.counts.values())
    print(f"gen_zvk_random: {blocks} blocks, {total} element-group instructions, "
          f"seed {args.seed} -> {args.out}")
    for name, number in program.counts.items():
        print(f"  {name:12} {number}")
    print(f"  {program.reshuffles} sources rewritten at another EEW, {program.key_loads} keys by "
          f"whole-register load, {program.unaligned_keys} keys not aligned to LMUL, "
          f"{program.same_register} with vd equal to a source, {program.chained} reading the "
          f"previous result, {program.zvbb} Zvbb and Zvbc ops, "
          f"{program.stored_bytes} result bytes stored")
    return 0


if __name__ == "__main__":
    sys.exit(main())
