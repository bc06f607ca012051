#!/usr/bin/env python3
"""Catalpa-PTS microcode assembler: ROM image, patch images, listings."""

import argparse
import ast
import os
import random
import re
import sys
import zlib

# ---------------------------------------------------------------------------
# ISA constants (mirror cpt_pkg)
# ---------------------------------------------------------------------------

ROM_WORDS = 2048
OVL_BASE = 0x800
OVL_WORDS = 512
RESET_VECTOR = 0x000
RECOVERY_VECTOR = 0x004
CAM_ENTRIES = 16
BLOCK_WRITE_LIMIT = 16
MAX_BODY_LEN = (1 << 10) - 1
MAX_BLOCK_OFFSET = (1 << 8) - 1
PHEX_WORDS = 4 + 2 * CAM_ENTRIES + OVL_WORDS
DEFAULT_SEED = 0xCA7A

OP = {
    "sigd": 0x01, "sigs": 0x02, "siga": 0x03, "alu": 0x04, "alui": 0x05,
    "li": 0x06, "movr": 0x07, "movw": 0x08, "rrd": 0x09, "rwr": 0x0A,
    "stat": 0x0B, "mrs": 0x0C, "dcmd": 0x0D, "grp": 0x0E, "loop": 0x0F,
    "setc": 0x10, "wrel": 0x11, "sweep": 0x12, "track": 0x13, "halt": 0x17,
    "jmp": 0x18, "br": 0x19, "blc": 0x1A, "call": 0x1B, "ret": 0x1C,
    "waitt": 0x1D, "waite": 0x1E, "wreq": 0x1F,
}
OP_NAME = {v: k for k, v in OP.items()}
HEADER_OPS = {OP["sigd"], OP["sigs"], OP["siga"]}
BLOCK_END_OPS = {OP[n] for n in ("halt", "jmp", "br", "blc", "call", "ret",
                                 "waitt", "waite", "wreq")}
FALL_OPS = {OP[n] for n in ("br", "blc", "call", "waitt", "waite", "wreq")}
TARGET_OPS = {OP[n] for n in ("jmp", "br", "blc", "call")}
TAGGED_OPS = {OP[n] for n in ("halt", "jmp", "br", "blc", "call", "ret",
                              "waite")}
TAG_SHIFT = 12
TAG_MASK = 0xFF
IDLE_BIT = 25
IDLE_WAIT = "waite.idle"
WRITE_OPS = {OP["rwr"], OP["stat"]}

ALU_FUNC = {"add": 0, "sub": 1, "and": 2, "or": 3, "xor": 4, "shl": 5,
            "shr": 6, "mov": 7, "cmp": 8, "min": 9, "max": 10}
COND = {"z": 0, "nz": 1, "lt": 2, "ge": 3, "all": 4, "notall": 5, "any": 6,
        "none": 7, "grant": 8, "nogrant": 9}
STAT_KIND = {"status": 0, "irq": 1}
DCMD_KIND = {"act": 0, "pre": 1, "prea": 2, "ref": 3, "hold": 4, "unhold": 5}
GRP_KIND = {"rd": 0, "wr": 1, "mpr": 2, "lvl": 3}
SWEEP_MODE = {"level": 0, "gate": 1, "reye": 2, "weye": 3}
EVENT = {"cmd": 0, "tick": 1, "sweep": 2, "group": 3, "refowed": 4,
         "swap": 5}
WIN_KIND = {"training": 0, "tracking": 1, "update": 2}

SPACE = {"seq": 0, "phy": 1, "edge": 2, "pat": 3, "cfc": 4, "regs": 5,
         "dce": 6}
# name -> (index, array stride or None)
UNIT_REGS = {
    "seq": {"events": 0x000, "flags": 0x001, "loop": (0x004, 4),
            "depth": 0x008},
    "regs": {"param": (0x000, 16), "cmd": 0x010, "retry_limit": 0x011,
             "err_limit": 0x012, "track_cfg": 0x013},
    "cfc": {"last_class": 0x000, "last_pc": 0x001, "consecutive": 0x002,
            "in_patched": 0x003, "count": (0x010, 16)},
    "dce": {"owed": 0x000, "win_kind": 0x001, "hold": 0x002,
            "refreshes": 0x003},
    "pat": {"mode": 0x000, "threshold": 0x001, "mpr_pattern": 0x002,
            "seed": (0x010, 5), "lane_pass": (0x020, 5),
            "lane_status": 0x028, "flags": 0x029},
    "edge": {"start_tap": 0x000, "end_tap": 0x001, "bursts": 0x002,
             "vref_index": 0x003, "lane_mask": 0x004, "probe_offset": 0x005,
             "bank": 0x006, "gate_offset": 0x007, "control": 0x008,
             "mpr_entry": 0x009, "mpr_exit": 0x00A, "status": 0x00F,
             "bit": (0x100, 40), "lane": (0x200, 5),
             "vref_lane": (0x300, 5), "vref_bit": (0x340, 40),
             "bit_offset": (0x380, 40), "lane_offset": (0x3C0, 5)},
}
PHY_CLASS = {"rd_dq": 0, "wr_dq": 1, "wr_dqs": 2, "rd_gate": 3, "rd_vref": 4}
PHY_PER_BIT = {"rd_dq", "wr_dq"}
PHY_SEL = {"bit": 0, "lane": 1, "all": 2}
MAX_LANES = 5
MAX_BITS = 40


class AsmError(Exception):
    pass


def parity_fix(word):
    """Set bit 31 so that the XOR of all 32 bits is zero."""
    word &= 0x7FFFFFFF
    if bin(word).count("1") & 1:
        word |= 0x80000000
    return word


def crc32_words(words):
    data = b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)
    return zlib.crc32(data) & 0xFFFFFFFF


# ---------------------------------------------------------------------------
# Source parsing
# ---------------------------------------------------------------------------

class Loc:
    def __init__(self, path, line):
        self.path = path
        self.line = line

    def __str__(self):
        return f"{self.path}:{self.line}"


class Insn:
    def __init__(self, mnem, ops, loc, text):
        self.mnem = mnem
        self.ops = ops
        self.loc = loc
        self.text = text
        self.target = None      # label name or Block for control transfers
        self.opcode = None

    def err(self, msg):
        return AsmError(f"{self.loc}: {msg}: '{self.text}'")


class Block:
    def __init__(self, index):
        self.index = index
        self.labels = []
        self.body = []
        self.addr = None
        self.s = self.d = self.a = None
        self.fixed_s = None     # patch: S taken from a replaced ROM block
        self.fixed_entry = None  # patch: entry class constant fixed by ROM
        self.next = None        # block placed right after this one
        self.join_added = False
        self.in_rom = False     # decoded ROM block (patch mode)

    @property
    def name(self):
        return self.labels[0] if self.labels else f".B{self.index}"

    @property
    def size(self):
        return 3 + len(self.body)

    @property
    def end(self):
        return self.body[-1] if self.body else None


_ALLOWED_AST = (ast.Expression, ast.BinOp, ast.UnaryOp, ast.Constant,
                ast.Name, ast.Load, ast.Add, ast.Sub, ast.Mult, ast.BitOr,
                ast.BitAnd, ast.BitXor, ast.LShift, ast.RShift, ast.USub,
                ast.UAdd, ast.Invert)


def eval_expr(text, env, where):
    try:
        tree = ast.parse(text.strip(), mode="eval")
    except SyntaxError as exc:
        raise AsmError(f"{where}: bad expression '{text}'") from exc
    for node in ast.walk(tree):
        if not isinstance(node, _ALLOWED_AST):
            raise AsmError(f"{where}: unsupported expression '{text}'")
        if isinstance(node, ast.Constant) and not isinstance(node.value, int):
            raise AsmError(f"{where}: not an integer '{text}'")
        if isinstance(node, ast.Name) and node.id not in env:
            raise AsmError(f"{where}: undefined symbol '{node.id}'")
    return int(eval(compile(tree, "<expr>", "eval"), {"__builtins__": {}},
                    dict(env)))


def split_ops(text):
    ops, depth, cur = [], 0, ""
    for ch in text:
        if ch in "([":
            depth += 1
        elif ch in ")]":
            depth -= 1
        if ch == "," and depth == 0:
            ops.append(cur.strip())
            cur = ""
        else:
            cur += ch
    if cur.strip():
        ops.append(cur.strip())
    return ops


LABEL_RE = re.compile(r"^([A-Za-z_][A-Za-z0-9_]*)\s*:(.*)$")
REDIRECT_RE = re.compile(
    r"^([A-Za-z_][A-Za-z0-9_]*)\s*(?:\+\s*(\S+))?\s*->\s*([A-Za-z_][A-Za-z0-9_]*)$")


def read_source(path, incdirs, seen=None):
    """Yield (Loc, text) with comments stripped and includes expanded."""
    seen = seen or []
    incdirs = list(incdirs) + [os.path.dirname(os.path.abspath(__file__))]
    if path in seen:
        raise AsmError(f"{path}: recursive include")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, raw in enumerate(lines, 1):
        text = raw.split(";", 1)[0].split("//", 1)[0].strip()
        if not text:
            continue
        loc = Loc(path, number)
        if text.startswith(".include"):
            name = text[len(".include"):].strip().strip('"')
            for base in [os.path.dirname(path)] + list(incdirs):
                candidate = os.path.join(base, name)
                if os.path.exists(candidate):
                    yield from read_source(candidate, incdirs, seen + [path])
                    break
            else:
                raise AsmError(f"{loc}: include '{name}' not found")
            continue
        yield loc, text


class Program:
    """One source program split into basic blocks."""

    def __init__(self, path, incdirs=(), defines=None):
        self.path = path
        self.env = dict(defines or {})
        self.blocks = []
        self.runs = []          # (org, [blocks])
        self.labels = {}
        self.prot = []          # ('begin'|'end', block index)
        self.redirects = []     # (loc, rom_label, k_expr, patch_label)
        self.exports = []
        self.version = None
        self._parse(list(read_source(path, incdirs)))

    def _new_block(self):
        block = Block(len(self.blocks))
        self.blocks.append(block)
        self.runs[-1][1].append(block)
        return block

    def _parse(self, lines):
        cur = None
        position = 0
        while position < len(lines):
            loc, text = lines[position]
            position += 1
            if text.split(None, 1)[0].lower() == ".rept":
                body, position = self._rept_body(lines, position, loc)
                for line_loc, line_text in self._rept_expand(loc, text, body):
                    cur = self._line(line_loc, line_text, cur)
                continue
            cur = self._line(loc, text, cur)

    def _rept_body(self, lines, position, loc):
        body = []
        while position < len(lines):
            line_loc, text = lines[position]
            position += 1
            word = text.split(None, 1)[0].lower()
            if word == ".endr":
                return body, position
            if word == ".rept":
                raise AsmError(f"{line_loc}: nested .rept")
            body.append((line_loc, text))
        raise AsmError(f"{loc}: .rept without .endr")

    def _rept_expand(self, loc, text, body):
        """Repeat the body with NAME replaced by first, first + 1, ..."""
        ops = split_ops(text.split(None, 1)[1] if " " in text else "")
        if len(ops) != 3 or not re.fullmatch(r"[A-Za-z_]\w*", ops[0]):
            raise AsmError(f"{loc}: .rept NAME, first, count")
        first = eval_expr(ops[1], self.env, loc)
        count = eval_expr(ops[2], self.env, loc)
        pattern = re.compile(r"\b" + ops[0] + r"\b")
        for value in range(first, first + count):
            for line_loc, line_text in body:
                if LABEL_RE.match(line_text):
                    raise AsmError(f"{line_loc}: label inside .rept")
                yield line_loc, pattern.sub(str(value), line_text)

    def _line(self, loc, text, cur):
        while True:
            match = LABEL_RE.match(text)
            if not match:
                break
            name = match.group(1)
            if name in self.labels:
                raise AsmError(f"{loc}: label '{name}' defined twice")
            if not self.runs:
                self.runs.append((None, []))
            if cur is None or cur.body:
                cur = self._new_block()
            cur.labels.append(name)
            self.labels[name] = cur
            text = match.group(2).strip()
        if not text:
            return cur
        if text.startswith("."):
            return self._directive(loc, text, cur)
        if not self.runs:
            self.runs.append((None, []))
        if cur is None:
            cur = self._new_block()
        parts = text.split(None, 1)
        insn = Insn(parts[0].lower(),
                    split_ops(parts[1]) if len(parts) > 1 else [],
                    loc, text)
        cur.body.append(insn)
        insn.opcode = mnemonic_opcode(insn)
        if insn.opcode in BLOCK_END_OPS:
            cur = None
        return cur

    def _directive(self, loc, text, cur):
        parts = text.split(None, 1)
        name = parts[0].lower()
        rest = parts[1].strip() if len(parts) > 1 else ""
        if name == ".equ":
            ops = split_ops(rest)
            if len(ops) != 2:
                raise AsmError(f"{loc}: .equ NAME, value")
            self.env[ops[0]] = eval_expr(ops[1], self.env, loc)
            return cur
        if name == ".org":
            addr = eval_expr(rest, self.env, loc)
            self.runs.append((addr, []))
            return None
        if name == ".protected":
            if rest not in ("begin", "end"):
                raise AsmError(f"{loc}: .protected begin|end")
            if not self.runs:
                self.runs.append((None, []))
            self.prot.append((rest, len(self.blocks), loc))
            return None
        if name == ".version":
            self.version = eval_expr(rest, self.env, loc)
            return cur
        if name == ".export":
            self.exports += [n.strip() for n in split_ops(rest)]
            return cur
        if name == ".redirect":
            match = REDIRECT_RE.match(rest)
            if not match:
                raise AsmError(f"{loc}: .redirect ROM_LABEL[+k] -> LABEL")
            self.redirects.append((loc, match.group(1), match.group(2),
                                   match.group(3)))
            return cur
        raise AsmError(f"{loc}: unknown directive '{name}'")


def mnemonic_opcode(insn):
    m = insn.mnem
    if m in ALU_FUNC:
        return OP["alu"]
    if m.endswith("i") and m[:-1] in ALU_FUNC:
        return OP["alui"]
    if m in ("li", "lih"):
        return OP["li"]
    if m == IDLE_WAIT:
        return OP["waite"]
    if m in OP and m not in ("sigd", "sigs", "siga", "alu", "alui"):
        return OP[m]
    raise insn.err("unknown mnemonic")


# ---------------------------------------------------------------------------
# Operand encoding
# ---------------------------------------------------------------------------

def field(value, width, insn, what):
    if value < 0 or value >= (1 << width):
        raise insn.err(f"{what} {value} does not fit {width} bits")
    return value


def reg(text, insn):
    match = re.fullmatch(r"r(\d+)", text.strip().lower())
    if not match or int(match.group(1)) > 15:
        raise insn.err(f"bad register '{text}'")
    return int(match.group(1))


def is_reg(text):
    return re.fullmatch(r"r(\d+)", text.strip().lower()) is not None


def unit_addr(text, insn, env):
    """Return the 16-bit unit address of names like edge.lane[2]."""
    match = re.fullmatch(r"([a-z]+)\.([a-z_]+?)(\d+)?(?:\[(.*)\])?",
                         text.strip())
    if not match:
        raise insn.err(f"bad unit address '{text}'")
    space, name, suffix, sub = match.groups()
    if space not in SPACE:
        raise insn.err(f"unknown unit '{space}'")
    if space == "phy":
        if suffix is not None or name not in PHY_CLASS or sub is None:
            raise insn.err(f"bad PHY setting '{text}'")
        words = sub.split(None, 1)
        sel = words[0]
        if sel not in PHY_SEL:
            raise insn.err("PHY selection is 'bit N', 'lane N' or 'all'")
        index = 0
        if sel != "all":
            if len(words) != 2:
                raise insn.err(f"missing index in '{text}'")
            index = eval_expr(words[1], env, insn.loc)
            limit = MAX_BITS if sel == "bit" else MAX_LANES
            if sel == "bit" and name not in PHY_PER_BIT:
                raise insn.err(f"{name} has no per-bit codes")
            if not 0 <= index < limit:
                raise insn.err(f"index {index} out of range")
        phy_index = (PHY_CLASS[name] << 9) | (PHY_SEL[sel] << 7) | index
        return (SPACE[space] << 12) | phy_index
    table = UNIT_REGS.get(space, {})
    entry = table.get(name)
    if entry is None and suffix is not None:
        entry = table.get(name)
    if entry is None:
        raise insn.err(f"unknown register '{space}.{name}'")
    if isinstance(entry, tuple):
        base, count = entry
        if suffix is not None:
            index = int(suffix)
        elif sub is not None:
            index = eval_expr(sub, env, insn.loc)
        else:
            raise insn.err(f"'{space}.{name}' needs an index")
        if not 0 <= index < count:
            raise insn.err(f"index {index} out of range")
        return (SPACE[space] << 12) | (base + index)
    if suffix is not None or sub is not None:
        raise insn.err(f"'{space}.{name}' takes no index")
    return (SPACE[space] << 12) | entry


def need(insn, count):
    if len(insn.ops) != count:
        raise insn.err(f"expected {count} operands")


def encode(insn, env, resolve, sig=0):
    """Encode one body instruction; resolve(name) gives a target address.

    A tagged block end carries the low bits of sig, its block's signature.
    """
    m, ops, op = insn.mnem, insn.ops, insn.opcode
    imm = lambda text, width, what="immediate": field(  # noqa: E731
        eval_expr(text, env, insn.loc), width, insn, what)
    operand = 0
    if op == OP["alu"]:
        func = ALU_FUNC[m]
        if m == "cmp":
            need(insn, 2)
            rd, rs, rt = 0, reg(ops[0], insn), reg(ops[1], insn)
        elif m == "mov":
            need(insn, 2)
            rd, rs, rt = reg(ops[0], insn), reg(ops[1], insn), 0
        else:
            need(insn, 3)
            rd, rs, rt = (reg(o, insn) for o in ops)
        operand = (rd << 22) | (rs << 18) | (rt << 14) | func
    elif op == OP["alui"]:
        func = ALU_FUNC[m[:-1]]
        if m == "cmpi":
            need(insn, 2)
            rd, rs, value = 0, reg(ops[0], insn), imm(ops[1], 14)
        elif m == "movi":
            need(insn, 2)
            rd, rs, value = reg(ops[0], insn), 0, imm(ops[1], 14)
        else:
            need(insn, 3)
            rd, rs, value = reg(ops[0], insn), reg(ops[1], insn), \
                imm(ops[2], 14)
        operand = (rd << 22) | (rs << 18) | (func << 14) | value
    elif op == OP["li"]:
        need(insn, 2)
        high = 1 if m == "lih" else 0
        operand = (reg(ops[0], insn) << 22) | (high << 21) | imm(ops[1], 16)
    elif op == OP["movr"]:
        need(insn, 2)
        operand = (reg(ops[0], insn) << 22) | unit_addr(ops[1], insn, env)
    elif op == OP["movw"]:
        need(insn, 2)
        operand = (reg(ops[1], insn) << 22) | unit_addr(ops[0], insn, env)
    elif op in (OP["rrd"], OP["rwr"]):
        need(insn, 2)
        mem = ops[1] if op == OP["rrd"] else ops[0]
        data = ops[0] if op == OP["rrd"] else ops[1]
        match = re.fullmatch(r"(.*)\((\s*r\d+\s*)\)", mem.strip())
        if not match:
            raise insn.err("memory operand is OFFSET(rN)")
        offset = imm(match.group(1) or "0", 8, "offset")
        base = reg(match.group(2), insn)
        if op == OP["rrd"]:
            operand = (reg(data, insn) << 22) | (base << 18) | offset
        else:
            operand = (base << 18) | (reg(data, insn) << 14) | offset
    elif op == OP["stat"]:
        if len(ops) not in (2, 3) or ops[0] not in STAT_KIND:
            raise insn.err("stat status|irq, value[, end]")
        job_end = 0
        if len(ops) == 3:
            if ops[2] != "end":
                raise insn.err("third operand of stat is 'end'")
            job_end = 1
        operand = (STAT_KIND[ops[0]] << 24) | (job_end << 23)
        if is_reg(ops[1]):
            operand |= (1 << 22) | (reg(ops[1], insn) << 18)
        else:
            operand |= imm(ops[1], 16)
    elif op == OP["mrs"]:
        need(insn, 2)
        match = re.fullmatch(r"mr([0-7])", ops[0].lower())
        if not match:
            raise insn.err("mode register is mr0..mr7")
        operand = int(match.group(1)) << 22
        if is_reg(ops[1]):
            operand |= (1 << 25) | (reg(ops[1], insn) << 18)
        else:
            operand |= imm(ops[1], 14)
    elif op == OP["dcmd"]:
        if not ops or ops[0] not in DCMD_KIND:
            raise insn.err("dcmd act|pre|prea|ref|hold|unhold")
        kind = ops[0]
        bank, row = 0, 0
        if kind == "act":
            need(insn, 3)
            bank, row = imm(ops[1], 4, "bank"), reg(ops[2], insn)
        elif kind == "pre":
            need(insn, 2)
            bank = imm(ops[1], 4, "bank")
        else:
            need(insn, 1)
        operand = (DCMD_KIND[kind] << 22) | (bank << 18) | (row << 14)
    elif op == OP["grp"]:
        if len(ops) not in (2, 3) or ops[0] not in GRP_KIND:
            raise insn.err("grp rd|wr|mpr|lvl, count|rN[, bank]")
        bank = imm(ops[2], 4, "bank") if len(ops) == 3 else 0
        operand = (GRP_KIND[ops[0]] << 24) | (bank << 14)
        if is_reg(ops[1]):
            operand |= (1 << 23) | (reg(ops[1], insn) << 18)
        else:
            operand |= imm(ops[1], 8, "count")
    elif op == OP["loop"]:
        need(insn, 2)
        lc = loop_counter(ops[0], insn)
        operand = lc << 24
        if is_reg(ops[1]):
            operand |= (1 << 23) | (reg(ops[1], insn) << 18)
        else:
            operand |= imm(ops[1], 16)
    elif op == OP["sweep"]:
        need(insn, 1)
        if ops[0] not in SWEEP_MODE:
            raise insn.err("sweep level|gate|reye|weye")
        operand = SWEEP_MODE[ops[0]] << 22
    elif op in (OP["setc"], OP["wrel"], OP["track"], OP["halt"], OP["ret"]):
        need(insn, 0)
    elif op in (OP["jmp"], OP["call"]):
        need(insn, 1)
        operand = field(resolve(insn), 12, insn, "target")
    elif op == OP["br"]:
        need(insn, 2)
        if ops[0] not in COND:
            raise insn.err(f"unknown condition '{ops[0]}'")
        operand = (COND[ops[0]] << 22) | field(resolve(insn), 12, insn,
                                               "target")
    elif op == OP["blc"]:
        need(insn, 2)
        operand = (loop_counter(ops[0], insn) << 20) | field(
            resolve(insn), 12, insn, "target")
    elif op == OP["waitt"]:
        need(insn, 1)
        if is_reg(ops[0]):
            operand = (1 << 25) | (reg(ops[0], insn) << 21)
        else:
            operand = imm(ops[0], 21, "cycles")
    elif op == OP["waite"]:
        if not ops:
            raise insn.err("waite needs at least one event")
        for name in ops:
            if name not in EVENT:
                raise insn.err(f"unknown event '{name}'")
            operand |= 1 << EVENT[name]
        if m == IDLE_WAIT:
            operand |= 1 << IDLE_BIT
    elif op == OP["wreq"]:
        need(insn, 2)
        if ops[0] not in WIN_KIND:
            raise insn.err("wreq training|tracking|update, bound|rN")
        operand = WIN_KIND[ops[0]] << 24
        if is_reg(ops[1]):
            operand |= (1 << 23) | (reg(ops[1], insn) << 18)
        else:
            operand |= imm(ops[1], 16, "bound")
    else:
        raise insn.err("cannot encode")
    if op in TAGGED_OPS:
        operand |= (sig & TAG_MASK) << TAG_SHIFT
    return parity_fix((op << 26) | operand)


def loop_counter(text, insn):
    match = re.fullmatch(r"lc([0-3])", text.strip().lower())
    if not match:
        raise insn.err("loop counter is lc0..lc3")
    return int(match.group(1))


def header(op, body_len, value):
    return parity_fix((op << 26) | (body_len << 16) | (value & 0xFFFF))


def target_name(insn):
    if insn.opcode == OP["jmp"] or insn.opcode == OP["call"]:
        return insn.ops[0].strip() if insn.ops else None
    if insn.opcode in (OP["br"], OP["blc"]):
        return insn.ops[1].strip() if len(insn.ops) > 1 else None
    return None


# ---------------------------------------------------------------------------
# Layout
# ---------------------------------------------------------------------------

def layout(prog, lo, hi, default_org):
    """Close blocks with join jumps, place them, and check the range."""
    for org, run in prog.runs:
        for position, block in enumerate(run):
            following = run[position + 1] if position + 1 < len(run) else None
            block.next = following
            end = block.end
            if end is not None and end.opcode in BLOCK_END_OPS:
                if end.opcode in FALL_OPS and following is None:
                    raise end.err("falls through past the end of its section")
                continue
            if following is None:
                where = end.loc if end else prog.path
                raise AsmError(f"{where}: block {block.name} has no "
                               "block-ending instruction")
            jump = Insn("jmp", [following.name], end.loc if end else None,
                        f"jmp {following.name}")
            jump.opcode = OP["jmp"]
            jump.target = following
            block.body.append(jump)
            block.join_added = True
    used = {}
    for org, run in prog.runs:
        addr = default_org if org is None else org
        for block in run:
            block.addr = addr
            addr += block.size
        for block in run:
            if not block.body:
                raise AsmError(f"{prog.path}: empty block {block.name}")
            if len(block.body) > MAX_BODY_LEN:
                raise AsmError(f"block {block.name} body of "
                               f"{len(block.body)} words is too long")
            for word in range(block.addr, block.addr + block.size):
                if not lo <= word <= hi:
                    raise AsmError(f"block {block.name} at {word:#05x} "
                                   f"is outside {lo:#05x}..{hi:#05x}")
                if word in used:
                    raise AsmError(f"block {block.name} overlaps "
                                   f"{used[word].name} at {word:#05x}")
                used[word] = block


def check_write_limit(block):
    writes = sum(1 for insn in block.body if insn.opcode in WRITE_OPS)
    if writes > BLOCK_WRITE_LIMIT:
        raise AsmError(f"block {block.name} has {writes} write-buffer writes,"
                       f" over the limit of {BLOCK_WRITE_LIMIT}")


# ---------------------------------------------------------------------------
# Signatures
# ---------------------------------------------------------------------------

class Classes:
    """Union-find over block entry and exit sides, with fixed constants."""

    def __init__(self):
        self.parent = {}
        self.fixed = {}
        self.why = {}

    def find(self, node):
        self.parent.setdefault(node, node)
        while self.parent[node] != node:
            self.parent[node] = self.parent[self.parent[node]]
            node = self.parent[node]
        return node

    def fix(self, node, value, why):
        root = self.find(node)
        if root in self.fixed and self.fixed[root] != value:
            raise AsmError(f"no signature solution: {why} needs class "
                           f"constant {value:#06x} but {self.why[root]} "
                           f"needs {self.fixed[root]:#06x}")
        self.fixed[root] = value
        self.why[root] = why

    def union(self, left, right, why):
        a, b = self.find(left), self.find(right)
        if a == b:
            return
        if a in self.fixed and b in self.fixed and \
                self.fixed[a] != self.fixed[b]:
            raise AsmError(f"no signature solution at {why}: it joins a "
                           f"class of constant {self.fixed[a]:#06x} "
                           f"({self.why[a]}) with one of constant "
                           f"{self.fixed[b]:#06x} ({self.why[b]})")
        self.parent[b] = a
        if b in self.fixed:
            self.fixed[a] = self.fixed[b]
            self.why[a] = self.why[b]

    def constants(self, nodes, rng, taken):
        """Give every unfixed class a fresh constant; return node -> c."""
        result = {}
        for node in nodes:
            root = self.find(node)
            if root not in self.fixed:
                value = fresh(rng, taken)
                self.fixed[root] = value
                self.why[root] = "assembler"
            result[node] = self.fixed[root]
        return result


def fresh(rng, taken):
    while True:
        value = rng.randrange(1, 1 << 16)
        if value not in taken:
            taken.add(value)
            return value


def successors(block, lookup):
    """Yield (kind, target block) for the block's exits.

    kind is 'edge' (Sreg and Areg carry over), 'call' (registers cleared)
    or 'return' (the block after a call, checked against this block).
    """
    end = block.end
    op = end.opcode
    if op in TARGET_OPS:
        target = lookup(end)
        yield ("call" if op == OP["call"] else "edge"), target
    if op in FALL_OPS:
        yield ("return" if op == OP["call"] else "edge"), block.next


def check_edges(edges):
    """Hardware check over every edge: s = Sreg ^ Areg ^ d_j must equal S_j."""
    for kind, src, dst in edges:
        if kind in ("call", "vector"):
            sreg, areg = 0, 0
        else:
            sreg, areg = src.s, src.a
        if sreg ^ areg ^ dst.d != dst.s:
            raise AsmError(f"signature check fails on {kind} edge "
                           f"{src.name if src else '-'} -> {dst.name}")


# ---------------------------------------------------------------------------
# ROM assembly
# ---------------------------------------------------------------------------

class RomImage:
    def __init__(self, prog, seed):
        self.prog = prog
        self.words = [0] * ROM_WORDS
        self.seed = seed
        self.edges = []
        self._build()

    def lookup(self, insn):
        name = target_name(insn)
        if isinstance(insn.target, Block):
            return insn.target
        if name not in self.prog.labels:
            raise insn.err(f"undefined label '{name}'")
        insn.target = self.prog.labels[name]
        return insn.target

    def _build(self):
        prog = self.prog
        layout(prog, 0, ROM_WORDS - 1, 0)
        blocks = prog.blocks
        by_addr = {b.addr: b for b in blocks}
        for vector in (RESET_VECTOR, RECOVERY_VECTOR):
            if vector not in by_addr:
                raise AsmError(f"no block at vector {vector:#05x}")
        if by_addr[RESET_VECTOR].size > RECOVERY_VECTOR - RESET_VECTOR:
            raise AsmError("reset block runs into the recovery vector")
        for block in blocks:
            check_write_limit(block)

        classes = Classes()
        for vector in (RESET_VECTOR, RECOVERY_VECTOR):
            self.edges.append(("vector", None, by_addr[vector]))
            classes.fix(("entry", by_addr[vector].index), 0,
                        f"vector {by_addr[vector].name}")
        for block in blocks:
            for kind, target in successors(block, self.lookup):
                if kind == "call":
                    classes.fix(("entry", target.index), 0,
                                f"subroutine {target.name}")
                else:
                    classes.union(("exit", block.index),
                                  ("entry", target.index),
                                  f"{block.name} -> {target.name}")
                self.edges.append((kind, block, target))

        rng = random.Random(self.seed)
        sigs = set()
        for block in blocks:
            block.s = fresh(rng, sigs)
        taken = {0}
        nodes = [(side, b.index) for b in blocks for side in ("entry", "exit")]
        const = classes.constants(nodes, rng, taken)
        for block in blocks:
            block.d = block.s ^ const[("entry", block.index)]
            block.a = block.s ^ const[("exit", block.index)]
        check_edges(self.edges)

        for block in blocks:
            words = emit_block(block, prog.env, self._resolve)
            for offset, word in enumerate(words):
                self.words[block.addr + offset] = word

        self.rom_id = crc32_words(self.words)
        self.prot_lo, self.prot_hi = protected_range(prog)
        if not self.prot_lo <= RESET_VECTOR <= self.prot_hi or \
                not self.prot_lo <= RECOVERY_VECTOR <= self.prot_hi:
            raise AsmError("the vectors must lie inside the protected range")
        for addr, insn in idle_waits(prog):
            if not self.prot_lo <= addr <= self.prot_hi:
                raise insn.err(f"idle wait at {addr:#05x} outside the "
                               "protected range")
        self.longest = max(b.size for b in blocks)
        self.longest_block = max(blocks, key=lambda b: b.size)

    def _resolve(self, insn):
        return self.lookup(insn).addr


def emit_block(block, env, resolve):
    length = len(block.body)
    words = [header(OP["sigd"], 0, block.d),
             header(OP["sigs"], length, block.s),
             header(OP["siga"], 0, block.a)]
    for insn in block.body:
        words.append(encode(insn, env, resolve, block.s))
    return words


def idle_waits(prog):
    """Yield (address, insn) of every idle wait of a placed program."""
    for block in prog.blocks:
        for position, insn in enumerate(block.body):
            if insn.mnem == IDLE_WAIT:
                yield block.addr + 3 + position, insn


def protected_range(prog):
    marks = prog.prot
    if [m[0] for m in marks] != ["begin", "end"]:
        raise AsmError(f"{prog.path}: exactly one .protected begin ... end "
                       "pair is required")
    first, last = marks[0][1], marks[1][1]
    if last <= first:
        raise AsmError(f"{marks[0][2]}: empty protected range")
    inside = prog.blocks[first:last]
    low = min(b.addr for b in inside)
    high = max(b.addr + b.size - 1 for b in inside)
    for block in prog.blocks:
        if block not in inside and block.addr + block.size - 1 >= low and \
                block.addr <= high:
            raise AsmError(f"block {block.name} lies between protected "
                           "blocks")
    return low, high


# ---------------------------------------------------------------------------
# ROM image decoding (the patch assembler works from the built ROM)
# ---------------------------------------------------------------------------

def decode_blocks(words, base=0, limit=None):
    """Split an image into blocks by its header words; return addr -> info."""
    limit = len(words) if limit is None else limit
    blocks = {}
    addr = 0
    while addr < limit:
        word = words[addr]
        if (word >> 26) & 0x1F != OP["sigd"]:
            addr += 1
            continue
        sigs, siga = words[addr + 1], words[addr + 2]
        if (sigs >> 26) & 0x1F != OP["sigs"] or \
                (siga >> 26) & 0x1F != OP["siga"]:
            raise AsmError(f"malformed header at {base + addr:#05x}")
        length = (sigs >> 16) & 0x3FF
        end = words[addr + 2 + length]
        info = Block(len(blocks))
        info.addr = base + addr
        info.d = word & 0xFFFF
        info.s = sigs & 0xFFFF
        info.a = siga & 0xFFFF
        info.length = length
        info.end_op = (end >> 26) & 0x1F
        info.end_target = end & 0xFFF if info.end_op in TARGET_OPS else None
        info.in_rom = True
        blocks[info.addr] = info
        addr += 3 + length
    return blocks


def rom_edges(blocks):
    """Edges of a decoded image: (kind, src, dst)."""
    edges = []
    for block in blocks.values():
        nxt = blocks.get(block.addr + 3 + block.length)
        if block.end_op in TARGET_OPS:
            target = blocks.get(block.end_target)
            if target is not None:
                kind = "call" if block.end_op == OP["call"] else "edge"
                edges.append((kind, block, target))
        if block.end_op in FALL_OPS and nxt is not None:
            kind = "return" if block.end_op == OP["call"] else "edge"
            edges.append((kind, block, nxt))
    return edges


def read_hex(path, count):
    with open(path, encoding="utf-8") as handle:
        words = [int(t, 16) for t in handle.read().split()
                 if not t.startswith("//")]
    if len(words) != count:
        raise AsmError(f"{path}: {len(words)} words, expected {count}")
    return words


def read_sym(path):
    symbols = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            parts = line.split()
            if len(parts) >= 2 and not line.startswith("//"):
                symbols[parts[0]] = int(parts[1], 16)
    return symbols


# ---------------------------------------------------------------------------
# Patch assembly
# ---------------------------------------------------------------------------

class PatchImage:
    def __init__(self, prog, rom_words, rom_sym, prot, seed,
                 allow_protected=False):
        self.prog = prog
        self.rom_words = rom_words
        self.rom_sym = rom_sym
        self.prot = prot
        self.rom_blocks = decode_blocks(rom_words)
        self.rom_id = crc32_words(rom_words)
        self.seed = seed
        self.allow_protected = allow_protected
        self.cam = []
        self.edges = []
        self._build()

    def lookup(self, insn):
        if isinstance(insn.target, Block):
            return insn.target
        name = target_name(insn)
        if name in self.prog.labels:
            insn.target = self.prog.labels[name]
        elif name in self.rom_sym:
            addr = self.rom_sym[name]
            if addr not in self.rom_blocks:
                raise insn.err(f"ROM label '{name}' is not a block start")
            insn.target = self.rom_blocks[addr]
        else:
            raise insn.err(f"undefined label '{name}'")
        return insn.target

    def _build(self):
        prog = self.prog
        layout(prog, OVL_BASE, OVL_BASE + OVL_WORDS - 1, OVL_BASE)
        for addr, insn in idle_waits(prog):
            raise insn.err(f"idle wait at {addr:#05x} outside the protected "
                           "range")
        for block in prog.blocks:
            check_write_limit(block)
        classes = Classes()
        rom_const = set()
        rom_sigs = set()
        for info in self.rom_blocks.values():
            rom_const.update((info.d ^ info.s, info.s ^ info.a))
            rom_sigs.add(info.s)
            classes.fix(("rom", info.addr), info.d ^ info.s,
                        f"ROM block at {info.addr:#05x}")

        # Redirects and the blocks they enter
        replaced = {}
        seen_addr = set()
        if len(prog.redirects) > CAM_ENTRIES:
            raise AsmError(f"more than {CAM_ENTRIES} redirects")
        for loc, rom_label, k_text, dst_label in prog.redirects:
            if rom_label not in self.rom_sym:
                raise AsmError(f"{loc}: unknown ROM label '{rom_label}'")
            if dst_label not in prog.labels:
                raise AsmError(f"{loc}: unknown patch label '{dst_label}'")
            src = self.rom_blocks.get(self.rom_sym[rom_label])
            if src is None:
                raise AsmError(f"{loc}: '{rom_label}' is not a block start")
            offset = eval_expr(k_text, prog.env, loc) if k_text else 0
            dst = prog.labels[dst_label]
            if offset == 0:
                rom_addr = src.addr
                if dst.fixed_s is not None or dst.fixed_entry is not None:
                    raise AsmError(f"{loc}: {dst_label} is entered by two "
                                   "redirects")
                dst.fixed_s = src.s
                dst.fixed_entry = src.d ^ src.s
                classes.fix(("entry", dst.index), src.d ^ src.s,
                            f"whole-block redirect of {rom_label}")
                replaced[src.addr] = dst
            else:
                if not 0 < offset < src.length or offset > MAX_BLOCK_OFFSET:
                    raise AsmError(f"{loc}: offset {offset} outside the body "
                                   f"of {rom_label} ({src.length} words)")
                rom_addr = src.addr + 3 + offset
                classes.fix(("entry", dst.index), src.s ^ src.a,
                            f"mid-block redirect from {rom_label}+{offset}")
                self.edges.append(("redirect", src, dst))
            if rom_addr in seen_addr:
                raise AsmError(f"{loc}: two redirects of {rom_addr:#05x}")
            seen_addr.add(rom_addr)
            if self.prot[0] <= rom_addr <= self.prot[1] and \
                    not self.allow_protected:
                raise AsmError(f"{loc}: {rom_label} lies in the protected "
                               "range")
            self.cam.append((rom_addr, dst, offset, src.s))

        # Edges of the overlay program
        for block in prog.blocks:
            for kind, target in successors(block, self.lookup):
                if target.in_rom and target.addr in replaced:
                    target = replaced[target.addr]
                if kind == "call":
                    if target.in_rom:
                        if target.d != target.s:
                            raise AsmError(f"ROM block {target.addr:#05x} "
                                           "is not a subroutine entry")
                    else:
                        classes.fix(("entry", target.index), 0,
                                    f"subroutine {target.name}")
                else:
                    node = ("rom", target.addr) if target.in_rom else \
                        ("entry", target.index)
                    classes.union(("exit", block.index), node,
                                  f"{block.name} -> {target.name}")
                self.edges.append((kind, block, target))

        # ROM edges into replaced blocks now land on the overlay block
        for kind, src, dst in rom_edges(self.rom_blocks):
            if dst.addr in replaced:
                self.edges.append((kind, src, replaced[dst.addr]))

        rng = random.Random(self.seed)
        sigs = set(rom_sigs)
        for block in prog.blocks:
            if block.fixed_s is None:
                block.s = fresh(rng, sigs)
            else:
                block.s = block.fixed_s
        taken = set(rom_const) | {0}
        nodes = [(side, b.index) for b in prog.blocks
                 for side in ("entry", "exit")]
        const = classes.constants(nodes, rng, taken)
        for block in prog.blocks:
            block.d = block.s ^ const[("entry", block.index)]
            block.a = block.s ^ const[("exit", block.index)]
        check_edges(self.edges)

        image = {}
        for block in prog.blocks:
            words = emit_block(block, prog.env, self._resolve)
            for offset, word in enumerate(words):
                image[block.addr - OVL_BASE + offset] = word
        self.count = max(image) + 1
        self.image = [image.get(i, 0) for i in range(OVL_WORDS)]
        self.longest = max(b.size for b in prog.blocks)

    def _resolve(self, insn):
        return self.lookup(insn).addr

    def cam_words(self):
        words = []
        for i in range(CAM_ENTRIES):
            if i < len(self.cam):
                rom_addr, dst, offset, sig = self.cam[i]
                lo = 1 | (rom_addr << 1) | ((dst.addr - OVL_BASE) << 12)
                hi = offset | (sig << 8)
            else:
                lo = hi = 0
            words += [lo, hi]
        return words

    def phex(self, version, rom_id=None, corrupt_crc=False):
        cam = self.cam_words()
        crc = crc32_words(self.image[:self.count] + cam)
        if corrupt_crc:
            crc ^= 0x00000001
        rom_id = self.rom_id if rom_id is None else rom_id
        return [version, rom_id, self.count, crc] + cam + self.image


# ---------------------------------------------------------------------------
# Output files
# ---------------------------------------------------------------------------

def generated_note(source):
    return (f"Generated by ucode/cpt_asm.py from {source}. Do not edit; "
            "edit the source and rerun the assembler.")


def listing(prog, title):
    lines = [f"// {title}"]
    for block in sorted(prog.blocks, key=lambda b: b.addr):
        names = ", ".join(block.labels) if block.labels else block.name
        lines.append("")
        lines.append(f"// block {names}: S={block.s:04x} d={block.d:04x} "
                     f"A={block.a:04x} L={len(block.body)}")
        heads = ["SIGD", "SIGS", "SIGA"]
        for offset, word in enumerate(block.words):
            addr = block.addr + offset
            text = heads[offset] if offset < 3 else block.body[offset - 3].text
            if offset >= 3 and block.join_added and offset == block.size - 1:
                text += "    (join)"
            lines.append(f"{addr:03x}  {word:08x}  {text}")
    return "\n".join(lines) + "\n"


def attach_words(prog, words, base):
    for block in prog.blocks:
        block.words = words[block.addr - base:block.addr - base + block.size]


def write_rom_outputs(rom, source, out_rtl, out_dir):
    prog = rom.prog
    note = generated_note(source)
    os.makedirs(out_dir, exist_ok=True)
    attach_words(prog, rom.words, 0)
    with open(os.path.join(out_dir, "rom.hex"), "w", encoding="utf-8") as f:
        f.write("".join(f"{w:08x}\n" for w in rom.words))
    with open(os.path.join(out_dir, "rom.lst"), "w", encoding="utf-8") as f:
        f.write(listing(prog, note))
    with open(os.path.join(out_dir, "rom.sym"), "w", encoding="utf-8") as f:
        f.write(f"// {note}\n")
        for name, block in sorted(prog.labels.items(),
                                  key=lambda kv: (kv[1].addr, kv[0])):
            f.write(f"{name} {block.addr:03x}\n")
        f.write(f"// protected {rom.prot_lo:03x} {rom.prot_hi:03x}\n")
    if out_rtl:
        write_rom_sv(rom, note, out_rtl)
        write_pkg_sv(rom, note, out_rtl)


def write_rom_sv(rom, note, out_rtl):
    lines = [f"// {note}", "// The microcode ROM as a constant table, "
             "registered at its output.", "",
             "`include \"cpt_assert.svh\"", "",
             "module cpt_ucode_rom (",
             "    input  logic        clk_i,",
             "    input  logic        en_i,",
             "    input  logic [10:0] addr_i,",
             "    output logic [31:0] data_o",
             ");", "",
             "  logic [31:0] word;",
             "  logic [31:0] data_q;", "",
             "  always_comb begin",
             "    case (addr_i)"]
    for addr, word in enumerate(rom.words):
        if word:
            lines.append(f"      11'h{addr:03x}: word = 32'h{word:08x};")
    lines += ["      default: word = 32'h00000000;",
              "    endcase",
              "  end", "",
              "  // Data register, no reset: its value is only used after "
              "an enabled read",
              "  always_ff @(posedge clk_i) begin",
              "    if (en_i) begin",
              "      data_q <= word;",
              "    end",
              "  end", "",
              "  assign data_o = data_q;", "",
              "  // The ROM has no reset, so the check runs from time zero",
              "  `CPT_ASSERT(AddrKnown_A, en_i |-> !$isunknown(addr_i), "
              "clk_i, 1'b1)", "",
              "endmodule", ""]
    with open(os.path.join(out_rtl, "cpt_ucode_rom.sv"), "w",
              encoding="utf-8") as f:
        f.write("\n".join(lines))


def sv_name(label):
    return "Rom" + "".join(part.capitalize() for part in label.split("_"))


def write_pkg_sv(rom, note, out_rtl):
    lines = [f"// {note}", "", "package cpt_ucode_pkg;", "",
             f"  localparam logic [31:0] RomId = 32'h{rom.rom_id:08x};",
             f"  localparam logic [10:0] ProtLo = 11'h{rom.prot_lo:03x};",
             f"  localparam logic [10:0] ProtHi = 11'h{rom.prot_hi:03x};",
             f"  localparam int unsigned LongestBlock = {rom.longest};", "",
             "  // ROM symbols"]
    exported = []
    for name in rom.prog.exports:
        if name not in rom.prog.labels:
            raise AsmError(f".export of unknown label '{name}'")
        exported.append((name, rom.prog.labels[name]))
    for name, block in sorted(exported, key=lambda kv: kv[1].addr):
        lines.append(f"  localparam logic [11:0] {sv_name(name)} = "
                     f"12'h{block.addr:03x};")
    lines += ["", "endpackage", ""]
    with open(os.path.join(out_rtl, "cpt_ucode_pkg.sv"), "w",
              encoding="utf-8") as f:
        f.write("\n".join(lines))


def write_hex(path, words, note):
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w", encoding="utf-8") as f:
        f.write(f"// {note}\n")
        f.write("".join(f"{w:08x}\n" for w in words))


# ---------------------------------------------------------------------------
# Command line
# ---------------------------------------------------------------------------

def parse_int(text):
    return int(text, 0)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpt_asm",
                                     description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_rom = sub.add_parser("rom", help="assemble the ROM")
    p_rom.add_argument("source")
    p_rom.add_argument("--out", required=True, help="build directory")
    p_rom.add_argument("--out-rtl", help="directory of the generated RTL")
    p_rom.add_argument("--seed", type=parse_int, default=DEFAULT_SEED)
    p_rom.add_argument("-I", dest="incdirs", action="append", default=[])
    p_patch = sub.add_parser("patch", help="assemble a patch image")
    p_patch.add_argument("source")
    p_patch.add_argument("--rom", required=True, help="rom.sym of the ROM")
    p_patch.add_argument("--rom-hex", help="rom.hex (default: next to "
                         "rom.sym)")
    p_patch.add_argument("--out", required=True, help=".phex file")
    p_patch.add_argument("--version", type=parse_int,
                         help="header version (default: .version or 1)")
    p_patch.add_argument("--rom-id", type=parse_int,
                         help="override the ROM identifier")
    p_patch.add_argument("--corrupt-crc", action="store_true")
    p_patch.add_argument("--allow-protected", action="store_true",
                         help="accept redirects in the protected range")
    p_patch.add_argument("--seed", type=parse_int, default=DEFAULT_SEED + 1)
    p_patch.add_argument("--listing", help="listing file")
    p_patch.add_argument("-I", dest="incdirs", action="append", default=[])
    p_all = sub.add_parser("patches", help="assemble every .s file of a "
                           "directory into OUT/NAME.phex and OUT/NAME.lst")
    p_all.add_argument("directory")
    p_all.add_argument("--rom", required=True, help="rom.sym of the ROM")
    p_all.add_argument("--rom-hex")
    p_all.add_argument("--out", required=True, help="output directory")
    p_all.add_argument("--seed", type=parse_int, default=DEFAULT_SEED + 1)
    p_all.add_argument("-I", dest="incdirs", action="append", default=[])
    args = parser.parse_args(argv)
    try:
        if args.cmd == "rom":
            prog = Program(args.source, args.incdirs)
            rom = RomImage(prog, args.seed)
            write_rom_outputs(rom, args.source, args.out_rtl, args.out)
            block = rom.longest_block
            print(f"rom: {sum(b.size for b in prog.blocks)} words in "
                  f"{len(prog.blocks)} blocks, id {rom.rom_id:08x}")
            print(f"rom: longest block {rom.longest} cycles ({block.name} at "
                  f"{block.addr:03x}); CFC_TIMEOUT at least {rom.longest + 2}, "
                  f"since a taken branch adds two refill cycles")
            print(f"rom: protected range {rom.prot_lo:03x}..{rom.prot_hi:03x}")
        elif args.cmd == "patch":
            build_patch(args, args.source, args.out, args.listing,
                        args.version, args.rom_id, args.corrupt_crc,
                        args.allow_protected)
        else:
            sources = sorted(n for n in os.listdir(args.directory)
                             if n.endswith(".s"))
            if not sources:
                raise AsmError(f"{args.directory}: no patch sources")
            os.makedirs(args.out, exist_ok=True)
            for name in sources:
                stem = os.path.join(args.out, name[:-2])
                build_patch(args, os.path.join(args.directory, name),
                            stem + ".phex", stem + ".lst", None, None,
                            False, False)
    except (AsmError, OSError) as exc:
        print(f"cpt_asm: error: {exc}", file=sys.stderr)
        return 1
    return 0


def build_patch(args, source, out, listing_path, version, rom_id,
                corrupt_crc, allow_protected):
    rom_hex = args.rom_hex or os.path.join(os.path.dirname(args.rom),
                                           "rom.hex")
    rom_words = read_hex(rom_hex, ROM_WORDS)
    sym = read_sym(args.rom)
    prot = read_prot(args.rom)
    prog = Program(source, args.incdirs)
    patch = PatchImage(prog, rom_words, sym, prot, args.seed,
                       allow_protected)
    if version is None:
        version = prog.version if prog.version is not None else 1
    words = patch.phex(version, rom_id, corrupt_crc)
    note = generated_note(source)
    write_hex(out, words, note)
    if listing_path:
        attach_words(prog, patch.image, OVL_BASE)
        with open(listing_path, "w", encoding="utf-8") as f:
            f.write(listing(prog, note))
    print(f"patch {os.path.basename(source)}: {patch.count} words, "
          f"{len(patch.cam)} redirects, version {words[0]}, "
          f"crc {words[3]:08x}, rom id {words[1]:08x}, "
          f"longest block {patch.longest} cycles")


def read_prot(path):
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("// protected"):
                parts = line.split()
                return int(parts[2], 16), int(parts[3], 16)
    raise AsmError(f"{path}: no protected range line")


if __name__ == "__main__":
    sys.exit(main())
