"""Control-flow check as the hardware does it, written apart from the assembler.

It decodes the image words with its own field positions and walks the
program: every block entry forms s = Sreg ^ Areg ^ d and compares it with S,
counts body words against L, compares the tag of a block end with Sreg, and
follows CAM redirects with their offset and source-signature checks. An idle
wait is legal only inside the protected range given to the machine.
"""

import random

SIGD, SIGS, SIGA = 0x01, 0x02, 0x03
HALT, JMP, BR, BLC, CALL, RET = 0x17, 0x18, 0x19, 0x1A, 0x1B, 0x1C
WAITT, WAITE, WREQ = 0x1D, 0x1E, 0x1F
ENDS = {HALT, JMP, BR, BLC, CALL, RET, WAITT, WAITE, WREQ}
TAGGED = {HALT, JMP, BR, BLC, CALL, RET, WAITE}
ILLEGAL = {0x00, 0x14, 0x15, 0x16}


class CheckError(Exception):
    pass


def opcode(word):
    return (word >> 26) & 0x1F


def parity_ok(word):
    return bin(word & 0xFFFFFFFF).count("1") % 2 == 0


def tag(word):
    return (word >> 12) & 0xFF


def is_idle(word):
    return opcode(word) == WAITE and (word >> 25) & 1 == 1


def check_end(pc, word, sig, prot):
    """Tag and idle-wait rules of a block-ending word."""
    if opcode(word) in TAGGED and tag(word) != sig & 0xFF:
        raise CheckError(f"tag at {pc:#05x}")
    if is_idle(word) and not (prot and prot[0] <= pc <= prot[1]):
        raise CheckError(f"idle wait outside the protected range at {pc:#05x}")


class Machine:
    def __init__(self, rom, overlay=None, cam=None, prot=None):
        self.rom = list(rom)
        self.prot = prot
        self.overlay = list(overlay or [])
        # cam: list of (valid, rom_addr, ovl_offset, blk_offset, src_sig)
        self.cam = [c for c in (cam or []) if c[0]]

    def word(self, pc):
        if pc < 0x800:
            return self.rom[pc]
        if pc - 0x800 < len(self.overlay):
            return self.overlay[pc - 0x800]
        raise CheckError(f"fetch outside the program at {pc:#05x}")

    def cam_hit(self, pc):
        if pc >= 0x800:
            return None
        for _, rom_addr, ovl, blk, sig in self.cam:
            if rom_addr == pc:
                return ovl, blk, sig
        return None

    def enter(self, pc, sreg, areg):
        """Check a block entry; return (pc of body, S, A, L)."""
        hit = self.cam_hit(pc)
        if hit is not None:
            if hit[1] != 0:
                raise CheckError(f"mid-block entry hit at a block start {pc:#05x}")
            pc = 0x800 + hit[0]
        words = [self.word(pc + i) for i in range(3)]
        for word in words:
            if not parity_ok(word):
                raise CheckError(f"parity at {pc:#05x}")
        if [opcode(w) for w in words] != [SIGD, SIGS, SIGA]:
            raise CheckError(f"no header at {pc:#05x}")
        d = words[0] & 0xFFFF
        s = words[1] & 0xFFFF
        length = (words[1] >> 16) & 0x3FF
        a = words[2] & 0xFFFF
        if sreg ^ areg ^ d != s:
            raise CheckError(f"signature at {pc:#05x}")
        return pc + 3, s, a, length

    def walk(self, start, steps, rng, on_block=None):
        """Random walk from a vector; return the visited block addresses."""
        stack = []
        visited = []
        pc, sreg, areg = start, 0, 0
        for _ in range(steps):
            body, sreg, areg, length = self.enter(pc, sreg, areg)
            visited.append(body - 3)
            if on_block:
                on_block(body - 3)
            count = 0
            pc = body
            while True:
                hit = self.cam_hit(pc) if count else None
                if hit is not None:
                    ovl, blk, sig = hit
                    if blk != count or sig != sreg:
                        raise CheckError(f"redirect check at {pc:#05x}")
                    body, sreg, areg, length = self.enter(0x800 + ovl, sreg,
                                                          areg)
                    visited.append(body - 3)
                    count, pc = 0, body
                    continue
                word = self.word(pc)
                if not parity_ok(word):
                    raise CheckError(f"parity at {pc:#05x}")
                op = opcode(word)
                if op in (SIGD, SIGS, SIGA) or op in ILLEGAL:
                    raise CheckError(f"header or illegal word in a body at {pc:#05x}")
                count += 1
                if op in ENDS:
                    if count != length:
                        raise CheckError(f"block length at {pc:#05x}")
                    check_end(pc, word, sreg, self.prot)
                    break
                if count >= length:
                    raise CheckError(f"missing block end at {pc:#05x}")
                pc += 1
            target = word & 0xFFF
            fall = pc + 1
            if op == HALT:
                return visited
            if op == JMP:
                pc = target
            elif op in (BR, BLC):
                pc = target if rng.random() < 0.5 else fall
            elif op == CALL:
                if len(stack) == 4:
                    raise CheckError("call stack overflow")
                stack.append((fall, sreg, areg))
                pc, sreg, areg = target, 0, 0
            elif op == RET:
                if not stack:
                    return visited
                pc, sreg, areg = stack.pop()
            else:
                pc = fall
        return visited


def blocks_of(words, base):
    """Decode block starts of an image: addr -> (d, S, A, L, end word)."""
    result = {}
    addr = 0
    while addr < len(words):
        if opcode(words[addr]) != SIGD:
            addr += 1
            continue
        length = (words[addr + 1] >> 16) & 0x3FF
        result[base + addr] = (words[addr] & 0xFFFF, words[addr + 1] & 0xFFFF,
                               words[addr + 2] & 0xFFFF, length,
                               words[addr + 2 + length])
        addr += 3 + length
    return result


def static_edges(machine, blocks):
    """Check every edge of every decoded block; return the edge count."""
    edges = 0
    for addr, (d, s, a, length, end) in blocks.items():
        op = opcode(end)
        check_end(addr + 2 + length, end, s, machine.prot)
        target = end & 0xFFF
        fall = addr + 3 + length
        succ = []
        if op in (JMP, BR, BLC):
            succ.append((target, s, a))
        if op in (BR, BLC, WAITT, WAITE, WREQ, CALL):
            succ.append((fall, s, a))
        if op == CALL:
            succ.append((target, 0, 0))
        for pc, sreg, areg in succ:
            machine.enter(pc, sreg, areg)
            edges += 1
    return edges


def random_walks(machine, starts, seeds, steps=400):
    seen = set()
    for seed in seeds:
        rng = random.Random(seed)
        for start in starts:
            seen.update(machine.walk(start, steps, rng))
    return seen
