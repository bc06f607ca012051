#!/usr/bin/env python3
"""Random legal microcode programs and patches for the fault-injection testbench."""

import argparse
import os
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from ucode import cpt_asm  # noqa: E402

# Image slot of one program in the packed file, and the number of programs
SLOT_WORDS = 512
DEFAULT_COUNT = 48
DEFAULT_SEED = 0x5EED
PATCH_TRIES = 8

SCRATCH = [f"r{n}" for n in range(1, 8)]
ALU_OPS = ["add", "sub", "and", "or", "xor", "min", "max"]
ALUI_OPS = ["addi", "subi", "andi", "ori", "xori", "shli", "shri"]
FLAG_CONDS = ["z", "nz", "lt", "ge"]
GROUP_CONDS = ["all", "notall", "any", "none"]
UNIT_READS = ["regs.param3", "regs.param8", "regs.cmd", "edge.lane[2]",
              "pat.flags", "dce.owed", "cfc.count[4]", "seq.flags",
              "seq.loop[1]", "seq.depth"]
UNIT_WRITES = ["pat.threshold", "edge.bursts", "edge.start_tap"]


class Writer:
    """Emits the source of one program from a seeded generator."""

    def __init__(self, rng, prefix=""):
        self.rng = rng
        self.lines = []
        self.labels = 0
        self.prefix = prefix
        self.hooks = []

    def label(self, stem):
        self.labels += 1
        return f"{self.prefix}{stem}_{self.labels}"

    def emit(self, text):
        self.lines.append("    " + text)

    def place(self, name):
        self.lines.append(f"{name}:")

    # Straight-line work: ALU, loads, unit and result accesses
    def straight(self):
        rng = self.rng
        for _ in range(rng.randint(1, 5)):
            pick = rng.random()
            rd, rs, rt = (rng.choice(SCRATCH) for _ in range(3))
            if pick < 0.25:
                self.emit(f"li {rd}, {rng.randrange(1 << 16):#x}")
            elif pick < 0.45:
                op = rng.choice(ALUI_OPS)
                small = rng.random() < 0.3
                imm = rng.randrange(1, 32) if small else rng.randrange(1 << 14)
                self.emit(f"{op} {rd}, {rs}, {imm:#x}")
            elif pick < 0.62:
                self.emit(f"{rng.choice(ALU_OPS)} {rd}, {rs}, {rt}")
            elif pick < 0.72:
                self.emit(f"movr {rd}, {rng.choice(UNIT_READS)}")
            elif pick < 0.78:
                self.emit(f"movw {rng.choice(UNIT_WRITES)}, {rs}")
            elif pick < 0.86:
                self.emit(f"rwr {rng.randrange(0, 0xF0):#x}(r0), {rs}")
            elif pick < 0.94:
                self.emit(f"rrd {rd}, {rng.randrange(0, 0xF0):#x}(r0)")
            else:
                self.emit(f"stat status, {0x100 | rng.randrange(1, 8):#x}")

    # A labeled block of straight work that a patch can replace or enter
    def hook(self):
        name = self.label("hook")
        self.place(name)
        start = len(self.lines)
        self.straight()
        body = len(self.lines) - start
        self.emit(f"jmp {name}_done")
        self.place(f"{name}_done")
        self.hooks.append((name, body))
        return name

    def condition(self):
        rng = self.rng
        if rng.random() < 0.8:
            rs = rng.choice(SCRATCH)
            self.emit(f"cmpi {rs}, {rng.randrange(1 << 14):#x}")
            return rng.choice(FLAG_CONDS)
        return rng.choice(GROUP_CONDS)

    def segment(self, depth, ctx):
        rng = self.rng
        choices = ["straight"] * 4 + ["if", "ifelse", "wait"] * 2
        choices += ["window", "sweep"]
        if ctx.get("hooks", True):
            choices += ["hook"]
        if depth < 2 and ctx["counters"]:
            choices += ["loop"] * 2
        if ctx["callees"]:
            choices += ["call"] * 3
        kind = rng.choice(choices)

        if kind == "straight":
            self.straight()
        elif kind == "hook":
            self.hook()
        elif kind == "if":
            skip = self.label("skip")
            self.emit(f"br {self.condition()}, {skip}")
            self.body(depth + 1, ctx, 1, 2)
            self.place(skip)
        elif kind == "ifelse":
            other, done = self.label("else"), self.label("endif")
            self.emit(f"br {self.condition()}, {other}")
            self.body(depth + 1, ctx, 1, 2)
            self.emit(f"jmp {done}")
            self.place(other)
            self.body(depth + 1, ctx, 1, 2)
            self.place(done)
        elif kind == "loop":
            counter = ctx["counters"][0]
            inner = dict(ctx, counters=ctx["counters"][1:])
            top = self.label("loop")
            self.emit(f"loop {counter}, {rng.randint(1, 3)}")
            self.place(top)
            self.body(depth + 1, inner, 1, 2)
            self.emit(f"blc {counter}, {top}")
        elif kind == "call":
            self.emit(f"call {rng.choice(ctx['callees'])}")
        elif kind == "wait":
            pick = rng.random()
            if pick < 0.5:
                self.emit(f"waitt {rng.randint(2, 48)}")
            elif pick < 0.8:
                self.emit("waite tick")
            else:
                self.emit("waite cmd, tick")
        elif kind == "window":
            none = self.label("nogrant")
            self.emit(f"wreq training, {rng.choice([64, 200, 1000])}")
            self.emit(f"br nogrant, {none}")
            self.emit(f"dcmd act, {rng.randrange(16)}, {rng.choice(SCRATCH)}")
            self.emit(f"grp {rng.choice(['rd', 'mpr', 'wr'])}, "
                      f"{rng.randint(1, 8)}, {rng.randrange(16)}")
            self.emit("waite group")
            self.emit(f"br {rng.choice(GROUP_CONDS)}, {none}")
            self.straight()
            self.place(none)
            self.emit("wrel")
        else:
            self.emit(f"sweep {rng.choice(['level', 'gate', 'reye'])}")
            self.emit("waite sweep")

    def body(self, depth, ctx, low, high):
        for _ in range(self.rng.randint(low, high)):
            self.segment(depth, ctx)


def program_source(seed, index):
    """Source of one program and the hooks a patch may take.

    Recovery reports the failed attempt and runs the program again from the
    start, as the ROM retries a job, so a run that falls back from a patch
    can be followed to its end.
    """
    rng = random.Random(seed)
    out = Writer(rng)
    leaves = [f"leaf_{k}" for k in range(rng.randint(1, 2))]
    subs = [f"sub_{k}" for k in range(rng.randint(1, 3))]
    head = [f"; Random program {index}, generator seed {seed:#x}",
            ".protected begin",
            ".org 0x000",
            "reset:",
            "    jmp main",
            ".org 0x004",
            "recovery:",
            "    li r0, 0",
            "    stat status, 0x300",
            "    jmp main",
            ".protected end"]

    # Main program with two hooks at its top level, which every run passes
    out.place("main")
    out.emit("li r0, 0")
    for name in SCRATCH:
        out.emit(f"li {name}, {rng.randrange(1 << 16):#x}")
    top = {"counters": ["lc0", "lc1"], "callees": subs}
    first = out.hook()
    out.body(0, top, 4, 7)
    second = out.hook()
    out.body(0, top, 4, 7)
    out.emit("stat status, 0x201, end")
    out.emit("jmp finish")

    # The status is committed by the signature check of the next block
    out.place("finish")
    out.emit("halt")

    # Subroutines begin with a block of their own, so a patch can replace
    # the entry of a called routine
    for name in subs:
        out.place(name)
        out.straight()
        out.emit(f"jmp {name}_body")
        out.place(f"{name}_body")
        out.body(1, {"counters": ["lc2"], "callees": leaves}, 2, 4)
        out.emit("ret")
    for name in leaves:
        out.place(name)
        out.body(1, {"counters": ["lc3"], "callees": []}, 1, 3)
        out.emit("ret")
    source = "\n".join(head + out.lines) + "\n"
    return source, {"top": [first, second], "hooks": out.hooks, "subs": subs}


def patch_source(seed, index, shape):
    """A patch of one program: a whole-block redirect of a top-level hook
    whose overlay code calls an overlay routine, a mid-block redirect of the
    other, and the entry block of one subroutine replaced."""
    rng = random.Random(seed)
    out = Writer(rng, prefix="p")
    hooks = dict(shape["hooks"])
    first, second = shape["top"]
    if rng.random() < 0.5:
        first, second = second, first
    sub = rng.choice(shape["subs"])
    ctx = {"counters": [], "callees": ["p_help"], "hooks": False}
    lines = [f"; Patch of random program {index}, generator seed {seed:#x}",
             f".redirect {first} -> p_whole",
             f".redirect {sub} -> p_{sub}"]

    out.place("p_whole")
    out.body(1, ctx, 1, 3)
    out.emit("call p_help")
    out.emit(f"jmp {first}_done")

    # The ROM executes the first words of the hook, the overlay the rest
    if hooks[second] >= 1:
        offset = rng.randint(1, hooks[second])
        lines.append(f".redirect {second} + {offset} -> p_mid")
        out.place("p_mid")
        out.body(1, ctx, 1, 2)
        out.emit(f"jmp {second}_done")

    out.place(f"p_{sub}")
    out.body(1, dict(ctx, callees=[]), 1, 2)
    out.emit(f"jmp {sub}_body")

    out.place("p_help")
    out.straight()
    out.emit("ret")
    return "\n".join(lines + out.lines) + "\n"


def assemble(path):
    prog = cpt_asm.Program(str(path))
    rom = cpt_asm.RomImage(prog, cpt_asm.DEFAULT_SEED)
    cpt_asm.attach_words(prog, rom.words, 0)
    return prog, rom


def assemble_patch(path, prog, rom):
    symbols = {name: block.addr for name, block in prog.labels.items()}
    patch_prog = cpt_asm.Program(str(path))
    patch = cpt_asm.PatchImage(patch_prog, rom.words, symbols,
                               (rom.prot_lo, rom.prot_hi),
                               cpt_asm.DEFAULT_SEED + 1)
    cpt_asm.attach_words(patch_prog, patch.image, cpt_asm.OVL_BASE)
    return patch_prog, patch


def make_patch(master, index, shape, prog, rom, out_dir):
    """Draws patches until one assembles; the overlay block classes can
    clash with the ROM's constants."""
    for _ in range(PATCH_TRIES):
        seed = master.randrange(1 << 32)
        path = Path(out_dir) / f"patch_{index:03d}.s"
        path.write_text(patch_source(seed, index, shape))
        try:
            patch_prog, patch = assemble_patch(path, prog, rom)
        except cpt_asm.AsmError:
            continue
        note = f"Generated by dv/fault/gen_programs.py, seed {seed:#x}"
        (Path(out_dir) / f"patch_{index:03d}.lst").write_text(
            cpt_asm.listing(patch_prog, note))
        return patch
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("--count", type=int, default=DEFAULT_COUNT)
    parser.add_argument("--seed", type=lambda t: int(t, 0),
                        default=DEFAULT_SEED)
    args = parser.parse_args(argv)

    os.makedirs(args.out, exist_ok=True)
    master = random.Random(args.seed)
    packed, info = [], [args.count]
    patches, patch_info = [], [args.count]
    index = 0
    tries = 0
    while index < args.count:
        tries += 1
        if tries > 20 * args.count:
            sys.exit("gen_programs: too many programs rejected")
        seed = master.randrange(1 << 32)
        source, shape = program_source(seed, index)
        path = Path(args.out) / f"prog_{index:03d}.s"
        path.write_text(source)
        try:
            prog, rom = assemble(path)
        except cpt_asm.AsmError as exc:
            sys.exit(f"gen_programs: program {index}: {exc}")
        used = max(b.addr + b.size for b in prog.blocks)
        # Draw again when a program outgrows its slot or takes no patch
        if used > SLOT_WORDS:
            continue
        patch = make_patch(master, index, shape, prog, rom, args.out)
        if patch is None:
            continue
        note = f"Generated by dv/fault/gen_programs.py, seed {seed:#x}"
        (Path(args.out) / f"prog_{index:03d}.lst").write_text(
            cpt_asm.listing(prog, note))
        packed.extend(rom.words[:SLOT_WORDS])
        info.append(rom.longest)
        patches.extend(patch.phex(1))
        patch_info.append(patch.longest)
        index += 1

    note = f"Generated by dv/fault/gen_programs.py --seed {args.seed:#x}"
    cpt_asm.write_hex(os.path.join(args.out, "programs.hex"), packed, note)
    cpt_asm.write_hex(os.path.join(args.out, "programs_info.hex"), info, note)
    cpt_asm.write_hex(os.path.join(args.out, "patches.hex"), patches, note)
    cpt_asm.write_hex(os.path.join(args.out, "patches_info.hex"), patch_info,
                      note)
    print(f"gen_programs: {args.count} programs and patches in {args.out}, "
          f"longest block {max(info[1:] + patch_info[1:])} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
