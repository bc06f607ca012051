"""Assembler tests: signatures, redirects, parity, CRC and the ROM itself."""

import os
import random
import re
import sys
import tempfile
import unittest
import zlib
from pathlib import Path

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, ROOT)
sys.path.insert(0, HERE)

from ucode import cpt_asm  # noqa: E402
import hwcheck  # noqa: E402

VECTORS = """
.protected begin
.org 0x000
reset:
    jmp main
.org 0x004
recovery:
    jmp main
.protected end
"""


def assemble(body, seed=1):
    with tempfile.NamedTemporaryFile("w", suffix=".s", delete=False) as f:
        f.write(VECTORS + body)
        path = f.name
    try:
        prog = cpt_asm.Program(path)
        return cpt_asm.RomImage(prog, seed)
    finally:
        os.unlink(path)


def prot_of(rom):
    return rom.prot_lo, rom.prot_hi


def check_rom(test, rom, walks=True):
    machine = hwcheck.Machine(rom.words, prot=prot_of(rom))
    blocks = hwcheck.blocks_of(rom.words, 0)
    edges = hwcheck.static_edges(machine, blocks)
    test.assertGreater(edges, 0)
    if walks:
        seen = hwcheck.random_walks(machine, [0x000, 0x004], range(20))
        test.assertTrue(seen)
    return machine, blocks


class Signatures(unittest.TestCase):

    def test_guarded_loop(self):
        # P branches to X or falls into L; L loops and exits to E; E jumps to X
        rom = assemble("""
main:
    li r1, 3
    cmpi r2, 0
    br z, x
loop:
    subi r1, r1, 1
    cmpi r1, 0
    br nz, loop
e:
    jmp x
x:
    halt
""")
        check_rom(self, rom)
        p = rom.prog.labels["main"]
        # The paper's rule would need two A values in P; per class one works
        self.assertEqual(p.s ^ p.a ^ rom.prog.labels["x"].d,
                         rom.prog.labels["x"].s)
        self.assertEqual(p.s ^ p.a ^ rom.prog.labels["loop"].d,
                         rom.prog.labels["loop"].s)

    def test_nested_loops(self):
        rom = assemble("""
main:
    loop lc0, 4
outer:
    loop lc1, 8
inner:
    addi r2, r2, 1
    blc lc1, inner
inner_done:
    blc lc0, outer
done:
    halt
""")
        check_rom(self, rom)

    def test_multi_exit_loop(self):
        rom = assemble("""
main:
    li r1, 10
head:
    cmpi r1, 5
    br z, exit_a
mid:
    cmpi r2, 0
    br nz, exit_b
tail:
    subi r1, r1, 1
    jmp head
exit_a:
    jmp out
exit_b:
    jmp out
out:
    halt
""")
        check_rom(self, rom)

    def test_calls_two_deep(self):
        rom = assemble("""
main:
    call outer_fn
after:
    call leaf
after2:
    halt
outer_fn:
    li r1, 1
    call leaf
outer_ret:
    cmpi r1, 0
    br z, outer_alt
outer_end:
    ret
outer_alt:
    ret
leaf:
    addi r1, r1, 1
    ret
""")
        machine, _ = check_rom(self, rom)
        for name in ("outer_fn", "leaf"):
            block = rom.prog.labels[name]
            self.assertEqual(block.d, block.s)
        visited = set(machine.walk(0, 50, random.Random(3)))
        self.assertIn(rom.prog.labels["leaf"].addr, visited)

    def test_two_successors_with_different_adjustments(self):
        # X is entered from P and from Q; Y only from P. The paper's rule
        # (d_X from one chosen predecessor, A set on the others) needs two
        # values of A_P here.
        rom = assemble("""
main:
    cmpi r1, 0
    br z, q
p:
    cmpi r2, 0
    br z, x
y:
    halt
q:
    jmp x
x:
    halt
""")
        check_rom(self, rom)

    def test_wrong_signature_is_caught(self):
        rom = assemble("""
main:
    cmpi r1, 0
    br z, other
fall:
    halt
other:
    halt
""")
        main = rom.prog.labels["main"]
        main.a ^= 0x0100
        with self.assertRaises(cpt_asm.AsmError):
            cpt_asm.check_edges(rom.edges)
        # The independent model sees the same fault in a corrupted image
        words = list(rom.words)
        words[main.addr + 2] = cpt_asm.parity_fix(words[main.addr + 2] ^ 0x100)
        machine = hwcheck.Machine(words, prot=prot_of(rom))
        with self.assertRaises(hwcheck.CheckError):
            hwcheck.static_edges(machine, hwcheck.blocks_of(words, 0))

    def test_illegal_edge_is_detected(self):
        rom = assemble("""
main:
    cmpi r1, 0
    br z, a
b:
    jmp c
a:
    halt
c:
    halt
""")
        machine = hwcheck.Machine(rom.words, prot=prot_of(rom))
        b = rom.prog.labels["b"]
        a = rom.prog.labels["a"]
        with self.assertRaises(hwcheck.CheckError):
            machine.enter(a.addr, b.s, b.a)

    def test_join_jump_and_block_split(self):
        rom = assemble("""
main:
    li r1, 1
next:
    halt
""")
        main = rom.prog.labels["main"]
        self.assertTrue(main.join_added)
        self.assertEqual(len(main.body), 2)
        check_rom(self, rom)

    def test_write_limit(self):
        writes = "".join(f"    rwr {i}(r0), r1\n" for i in range(17))
        with self.assertRaises(cpt_asm.AsmError):
            assemble("main:\n" + writes + "    halt\n")


def labels_at(rom, addr):
    return next(b for b in rom.prog.blocks if b.addr == addr)


class Repeat(unittest.TestCase):

    def test_rept_substitutes_the_name(self):
        rom = assemble("""
main:
.rept BIT, 3, 2
    movr r1, edge.vref_bit[BIT]
    movw phy.wr_dq[bit BIT], r1
    rwr 0x48 + BIT(r0), r1
.endr
    halt
""")
        body = rom.words[rom.prog.labels["main"].addr + 3:]
        strip = lambda w: w & 0x7FFFFFFF  # noqa: E731
        self.assertEqual(strip(body[0]), (0x07 << 26) | (1 << 22) | (2 << 12)
                         | (0x340 + 3))
        self.assertEqual(strip(body[1]), (0x08 << 26) | (1 << 22) | (1 << 12)
                         | (1 << 9) | 3)
        self.assertEqual(strip(body[2]), (0x0A << 26) | (1 << 14) | 0x4B)
        self.assertEqual(strip(body[3]), (0x07 << 26) | (1 << 22) | (2 << 12)
                         | (0x340 + 4))
        self.assertEqual(len(rom.prog.labels["main"].body), 7)

    def test_rept_errors(self):
        for text in ("main:\n.rept X, 0, 2\nlab:\n    halt\n.endr\n",
                     "main:\n.rept X, 0, 2\n.rept Y, 0, 2\n.endr\n.endr\n",
                     "main:\n.rept X, 0, 2\n    halt\n",
                     "main:\n.rept 0, 2\n.endr\n    halt\n"):
            with self.assertRaises(cpt_asm.AsmError, msg=text):
                assemble(text)

    def test_name_is_a_whole_word(self):
        rom = assemble("""
.equ B_BASE, 0x10
main:
.rept B, 1, 1
    li r1, B_BASE + B
.endr
    halt
""")
        body = rom.words[rom.prog.labels["main"].addr + 3:]
        self.assertEqual(body[0] & 0xFFFF, 0x11)


class Encoding(unittest.TestCase):

    def test_parity_every_word(self):
        rom = self.rom_image()
        for word in rom.words:
            self.assertTrue(hwcheck.parity_ok(word), f"{word:08x}")

    def test_fields(self):
        rom = assemble("""
main:
    movw phy.wr_dqs[lane 2], r3
    movr r4, phy.rd_dq[bit 17]
    movw phy.wr_dqs[all], r1
    movr r5, edge.lane[1]
    movr r6, regs.param3
    rwr 0xF0(r0), r7
    stat status, 0x0201, end
    waite cmd, tick
main2:
    halt
""")
        body = rom.words[rom.prog.labels["main"].addr + 3:]
        strip = lambda w: w & 0x7FFFFFFF  # noqa: E731
        self.assertEqual(strip(body[0]), (0x08 << 26) | (3 << 22) | (1 << 12)
                         | (2 << 9) | (1 << 7) | 2)
        self.assertEqual(strip(body[1]), (0x07 << 26) | (4 << 22) | (1 << 12)
                         | (0 << 9) | (0 << 7) | 17)
        self.assertEqual(strip(body[2]), (0x08 << 26) | (1 << 22) | (1 << 12)
                         | (2 << 9) | (2 << 7))
        self.assertEqual(strip(body[3]), (0x07 << 26) | (5 << 22) | (2 << 12)
                         | 0x201)
        self.assertEqual(strip(body[4]), (0x07 << 26) | (6 << 22) | (5 << 12)
                         | 3)
        self.assertEqual(strip(body[5]), (0x0A << 26) | (7 << 14) | 0xF0)
        self.assertEqual(strip(body[6]), (0x0B << 26) | (1 << 23) | 0x0201)
        main_s = rom.prog.labels["main"].s
        self.assertEqual(strip(body[7]), (0x1E << 26) | ((main_s & 0xFF) << 12)
                         | 0x03)

    def test_dce_indices_match_package(self):
        # The engine's register indices come from cpt_pkg.sv
        text = Path(ROOT, "rtl", "cpt_pkg.sv").read_text()
        found = {re.sub(r"(?<!^)([A-Z])", r"_\1", name).lower(): int(value, 16)
                 for name, value in re.findall(
                     r"localparam logic \[11:0\] DceIdx(\w+) = 12'h([0-9a-fA-F]+);",
                     text)}
        self.assertIn("refreshes", found)
        self.assertEqual(found, cpt_asm.UNIT_REGS["dce"])

    def test_block_end_tags(self):
        rom = assemble("""
main:
    cmpi r1, 0
    br z, other
fall:
    loop lc1, 3
spin:
    blc lc1, spin
waits:
    waitt 0xFFFFF
request:
    wreq training, 0xFFFF
event:
    waite sweep, refowed
caller:
    call sub
after:
    jmp other
other:
    halt
sub:
    li r2, 1
    ret
""")
        tagged = {cpt_asm.OP[n] for n in ("halt", "jmp", "br", "blc", "call",
                                          "ret", "waite")}
        self.assertEqual(tagged, cpt_asm.TAGGED_OPS)
        seen = set()
        for block in rom.prog.blocks:
            end = rom.words[block.addr + 2 + len(block.body)]
            op = (end >> 26) & 0x1F
            self.assertTrue(hwcheck.parity_ok(end), block.name)
            seen.add(op)
            if op in tagged:
                self.assertEqual((end >> 12) & 0xFF, block.s & 0xFF,
                                 block.name)
        self.assertEqual(seen, tagged | {cpt_asm.OP["waitt"],
                                         cpt_asm.OP["wreq"]})
        # WAITT and WREQ keep their operands in those bits
        waits = rom.prog.labels["waits"]
        self.assertEqual(rom.words[waits.addr + 3] & 0x1FFFFF, 0xFFFFF)
        request = rom.prog.labels["request"]
        self.assertEqual(rom.words[request.addr + 3] & 0xFFFF, 0xFFFF)
        # Target and condition are untouched by the tag
        main = rom.prog.labels["main"]
        br = rom.words[main.addr + 4]
        self.assertEqual(br & 0xFFF, rom.prog.labels["other"].addr)
        self.assertEqual((br >> 22) & 0xF, cpt_asm.COND["z"])
        check_rom(self, rom)

    def test_tag_mismatch_is_caught(self):
        rom = assemble("""
main:
    li r1, 1
    call sub
after:
    halt
sub:
    ret
""")
        for name in ("main", "after", "sub"):
            block = rom.prog.labels[name]
            words = list(rom.words)
            pc = block.addr + 2 + len(block.body)
            words[pc] = cpt_asm.parity_fix(words[pc] ^ (1 << 12))
            machine = hwcheck.Machine(words, prot=prot_of(rom))
            with self.assertRaises(hwcheck.CheckError, msg=name):
                hwcheck.static_edges(machine, hwcheck.blocks_of(words, 0))

    def test_tag_bits_in_parity(self):
        rom = assemble("""
main:
    jmp next
next:
    halt
""")
        for name in ("main", "next"):
            block = rom.prog.labels[name]
            word = rom.words[block.addr + 3]
            self.assertTrue(hwcheck.parity_ok(word))
            for bit in range(12, 20):
                self.assertFalse(hwcheck.parity_ok(word ^ (1 << bit)))

    def test_idle_wait(self):
        source = """
.protected begin
.org 0x000
reset:
    jmp idle
.org 0x004
recovery:
    jmp idle
idle:
    waite.idle cmd, tick
idle_next:
    jmp main
.protected end
main:
    waite cmd
main_next:
    jmp idle
"""
        with tempfile.NamedTemporaryFile("w", suffix=".s", delete=False) as f:
            f.write(source)
            path = f.name
        try:
            rom = cpt_asm.RomImage(cpt_asm.Program(path), 3)
        finally:
            os.unlink(path)
        idle = rom.prog.labels["idle"]
        word = rom.words[idle.addr + 3]
        self.assertEqual(word & 0x7FFFFFFF, (0x1E << 26) | (1 << 25)
                         | ((idle.s & 0xFF) << 12) | 0x03)
        self.assertTrue(hwcheck.parity_ok(word))
        main = rom.prog.labels["main"]
        self.assertEqual((rom.words[main.addr + 3] >> 25) & 1, 0)
        check_rom(self, rom)
        # Out of the range, the same word is illegal to the model
        words = list(rom.words)
        words[main.addr + 3] = cpt_asm.parity_fix(
            words[main.addr + 3] | (1 << 25))
        machine = hwcheck.Machine(words, prot=prot_of(rom))
        with self.assertRaises(hwcheck.CheckError):
            hwcheck.static_edges(machine, hwcheck.blocks_of(words, 0))

    def test_idle_wait_outside_protected_rejected(self):
        with self.assertRaisesRegex(cpt_asm.AsmError, "protected"):
            assemble("""
main:
    waite.idle cmd
next:
    halt
""")

    def test_crc_known_value(self):
        words = [int.from_bytes(b"1234", "little"),
                 int.from_bytes(b"5678", "little")]
        self.assertEqual(cpt_asm.crc32_words(words), 0x9AE0DAAF)

    def rom_image(self):
        prog = cpt_asm.Program(os.path.join(ROOT, "ucode", "rom.s"))
        return cpt_asm.RomImage(prog, cpt_asm.DEFAULT_SEED)


class Rom(unittest.TestCase):

    @classmethod
    def setUpClass(cls):
        prog = cpt_asm.Program(os.path.join(ROOT, "ucode", "rom.s"))
        cls.rom = cpt_asm.RomImage(prog, cpt_asm.DEFAULT_SEED)

    def test_vectors(self):
        labels = self.rom.prog.labels
        self.assertEqual(labels["reset"].addr, 0x000)
        self.assertEqual(labels["reset"].size, 4)
        self.assertEqual(labels["recovery"].addr, 0x004)

    def test_protected_range(self):
        labels = self.rom.prog.labels
        lo, hi = self.rom.prot_lo, self.rom.prot_hi
        for name in ("reset", "recovery", "rec_halt", "idle", "idle_track",
                     "idle_return"):
            self.assertTrue(lo <= labels[name].addr <= hi, name)
        for name in ("job_wl", "wl_cfg", "wl_results", "dispatch_job",
                     "job_track"):
            self.assertGreater(labels[name].addr, hi, name)

    def test_edges_and_walks(self):
        machine, blocks = check_rom(self, self.rom, walks=False)
        seen = hwcheck.random_walks(machine, [0x000, 0x004], range(200),
                                    steps=300)
        self.assertGreater(len(seen), len(blocks) * 3 // 4)

    def test_block_write_limit(self):
        for block in self.rom.prog.blocks:
            writes = sum(1 for i in block.body
                         if i.opcode in cpt_asm.WRITE_OPS)
            self.assertLessEqual(writes, 16)

    def test_job_routines_outside_protected_range(self):
        labels = self.rom.prog.labels
        hi = self.rom.prot_hi
        for name in ("job_rg", "rt_rg", "job_re", "rt_re", "job_we", "rt_we",
                     "job_full", "job_stages", "job_apply", "trk_enter",
                     "sweep_cfg", "pay_owed", "lane_min", "vref_found"):
            self.assertGreater(labels[name].addr, hi, name)
        for name in ("rec_fatal", "rec_release_check", "rec_release_refresh",
                     "rec_mr6", "idle_cmd"):
            self.assertLessEqual(labels[name].addr, hi, name)

    def test_call_depth(self):
        # Deepest call chain below each block, by relaxation over every edge
        # until nothing changes; recursion would never settle. The sequencer
        # has four return slots.
        blocks = self.rom.prog.blocks
        below = {b.index: 0 for b in blocks}
        for _ in range(len(blocks) + 1):
            changed = False
            for block in blocks:
                deepest = 0
                for kind, target in cpt_asm.successors(block,
                                                       self.rom.lookup):
                    extra = 1 if kind == "call" else 0
                    deepest = max(deepest, extra + below[target.index])
                if deepest != below[block.index]:
                    below[block.index] = deepest
                    changed = True
            if not changed:
                break
        self.assertFalse(changed, "call depth does not settle")
        labels = self.rom.prog.labels
        self.assertLessEqual(max(below.values()), 4)
        self.assertEqual(below[labels["job_full"].index], 2)
        self.assertEqual(below[labels["recovery"].index], 2)

    def test_walks_from_every_routine(self):
        machine = hwcheck.Machine(self.rom.words, prot=prot_of(self.rom))
        labels = self.rom.prog.labels
        starts = [labels[name].addr for name in
                  ("rt_wl", "rt_rg", "rt_re", "rt_we", "job_open",
                   "sweep_cfg", "pay_owed", "payback", "sweep_event",
                   "lane_found", "vref_found", "lane_min")]
        for start in starts:
            self.assertEqual(labels_at(self.rom, start).d,
                             labels_at(self.rom, start).s)
        seen = hwcheck.random_walks(machine, starts, range(50), steps=400)
        for name in ("re_set4", "we_set4", "rg_set4", "we_last", "we_notfound",
                     "rg_notfound", "wl_notfound", "sweep_ended",
                     "sweep_paused", "wl_reenter", "rg_reenter", "re_reenter",
                     "we_reenter"):
            self.assertIn(labels[name].addr, seen, name)

    def test_every_job_reachable_from_dispatch(self):
        machine = hwcheck.Machine(self.rom.words, prot=prot_of(self.rom))
        labels = self.rom.prog.labels
        seen = hwcheck.random_walks(machine, [0x000, 0x004], range(400),
                                    steps=200)
        for name in ("job_wl", "job_rg", "job_re", "job_we", "job_full",
                     "job_apply", "job_trk_cfg", "job_track", "trk_exit",
                     "stage_wl", "stage_rg", "stage_re", "stage_we",
                     "rec_mr6", "rec_release_restart", "rec_release_next",
                     "rec_halt"):
            self.assertIn(labels[name].addr, seen, name)

    def test_longest_block_under_reset_timeout(self):
        # CFC_TIMEOUT resets to 256 cycles
        self.assertLess(self.rom.longest, 256)

    def test_rom_tags_and_idle_waits(self):
        idle = []
        for block in self.rom.prog.blocks:
            pc = block.addr + 2 + len(block.body)
            end = self.rom.words[pc]
            op = (end >> 26) & 0x1F
            if op in cpt_asm.TAGGED_OPS:
                self.assertEqual((end >> 12) & 0xFF, block.s & 0xFF,
                                 block.name)
            if hwcheck.is_idle(end):
                idle.append(pc)
        labels = self.rom.prog.labels
        self.assertEqual(sorted(idle), sorted(labels[n].addr + 3 for n in
                                              ("idle", "idle_track")))
        for pc in idle:
            self.assertTrue(self.rom.prot_lo <= pc <= self.rom.prot_hi)

    def test_rom_fits(self):
        used = sum(b.size for b in self.rom.prog.blocks)
        self.assertLessEqual(used, cpt_asm.ROM_WORDS)

    def test_rom_id(self):
        data = b"".join(w.to_bytes(4, "little") for w in self.rom.words)
        self.assertEqual(self.rom.rom_id, zlib.crc32(data))


class Patches(unittest.TestCase):

    @classmethod
    def setUpClass(cls):
        prog = cpt_asm.Program(os.path.join(ROOT, "ucode", "rom.s"))
        cls.rom = cpt_asm.RomImage(prog, cpt_asm.DEFAULT_SEED)
        cls.sym = {n: b.addr for n, b in prog.labels.items()}
        cls.prot = (cls.rom.prot_lo, cls.rom.prot_hi)

    def patch(self, text, **kwargs):
        with tempfile.NamedTemporaryFile("w", suffix=".s", delete=False,
                                         dir=os.path.join(ROOT, "ucode")) as f:
            f.write(text)
            path = f.name
        try:
            prog = cpt_asm.Program(path)
            return cpt_asm.PatchImage(prog, self.rom.words, self.sym,
                                      self.prot, 5, **kwargs)
        finally:
            os.unlink(path)

    def machine(self, patch):
        cam = []
        words = patch.cam_words()
        for i in range(16):
            lo, hi = words[2 * i], words[2 * i + 1]
            cam.append((lo & 1, (lo >> 1) & 0x7FF, (lo >> 12) & 0x1FF,
                        hi & 0xFF, (hi >> 8) & 0xFFFF))
        return hwcheck.Machine(self.rom.words, patch.image, cam, self.prot)

    def check_patch(self, patch):
        machine = self.machine(patch)
        rom_blocks = hwcheck.blocks_of(self.rom.words, 0)
        ovl_blocks = hwcheck.blocks_of(patch.image, 0x800)
        hwcheck.static_edges(machine, rom_blocks)
        hwcheck.static_edges(machine, ovl_blocks)
        seen = hwcheck.random_walks(machine, [0x000, 0x004], range(200),
                                    steps=300)
        self.assertTrue(any(a >= 0x800 for a in seen))
        return machine

    def test_whole_block_patch_file(self):
        patch = self.patch_file("wl_patch_whole.s")
        self.assertEqual(len(patch.cam), 1)
        rom_addr, dst, offset, sig = patch.cam[0]
        self.assertEqual(rom_addr, self.sym["wl_cfg"])
        self.assertEqual(offset, 0)
        self.assertEqual(dst.s, self.rom.prog.labels["wl_cfg"].s)
        self.assertEqual(sig, dst.s)
        self.check_patch(patch)

    def test_mid_block_patch_file(self):
        patch = self.patch_file("wl_patch_mid.s")
        entries = {e[2]: e for e in patch.cam}
        rom_addr, dst, offset, sig = entries[2]
        source = self.rom.prog.labels["wl_results"]
        self.assertEqual(rom_addr, source.addr + 3 + 2)
        self.assertEqual(sig, source.s)
        self.assertEqual(source.s ^ source.a ^ dst.d, dst.s)
        self.check_patch(patch)

    def patch_file(self, name):
        path = os.path.join(ROOT, "dv", "tests", "cases", name)
        prog = cpt_asm.Program(path, [os.path.join(ROOT, "ucode")])
        return cpt_asm.PatchImage(prog, self.rom.words, self.sym, self.prot,
                                  5)

    def test_overlay_loop_exits_to_rom(self):
        # A multi-block overlay routine with a loop, leaving at two ROM blocks
        patch = self.patch("""
.redirect wl_cfg -> p_cfg
p_cfg:
    li r4, 3
p_loop:
    subi r4, r4, 1
    cmpi r4, 0
    br nz, p_loop
p_out:
    cmpi r5, 0
    br z, p_alt
p_main:
    sweep level
    jmp wl_wait
p_alt:
    sweep level
    jmp wl_wait
""")
        self.check_patch(patch)

    def test_mid_block_redirect_with_call(self):
        patch = self.patch("""
.redirect wl_cfg + 5 -> p_mid
p_mid:
    call p_helper
p_back:
    jmp wl_wait
p_helper:
    li r2, 1
    ret
""")
        self.check_patch(patch)
        self.assertEqual(patch.cam[0][2], 5)

    def test_conflicting_rom_exits_rejected(self):
        # p_cfg leaves to wl_exit and falls into p_res, whose entry the
        # redirect of wl_results fixes to another ROM class
        with self.assertRaises(cpt_asm.AsmError):
            self.patch("""
.redirect wl_cfg -> p_cfg
.redirect wl_results -> p_res
p_cfg:
    cmpi r1, 0
    br z, wl_exit
p_res:
    jmp wl_check
""")

    def test_protected_redirect_rejected(self):
        text = """
.redirect idle -> p_idle
p_idle:
    waite cmd
p_after:
    jmp idle_cmd
"""
        with self.assertRaises(cpt_asm.AsmError):
            self.patch(text)
        patch = self.patch(text, allow_protected=True)
        self.assertEqual(patch.cam[0][0], self.sym["idle"])

    def test_idle_wait_in_patch_rejected(self):
        text = """
.redirect wl_cfg -> p
p:
    waite.idle cmd
p_after:
    jmp wl_wait
"""
        with self.assertRaisesRegex(cpt_asm.AsmError, "protected"):
            self.patch(text)
        with self.assertRaisesRegex(cpt_asm.AsmError, "protected"):
            self.patch(text, allow_protected=True)

    def test_overlay_tags(self):
        patch = self.patch_file("wl_patch_mid.s")
        blocks = hwcheck.blocks_of(patch.image, 0x800)
        self.assertTrue(blocks)
        for addr, (d, s, a, length, end) in blocks.items():
            op = (end >> 26) & 0x1F
            if op in cpt_asm.TAGGED_OPS:
                self.assertEqual((end >> 12) & 0xFF, s & 0xFF, hex(addr))
        self.check_patch(patch)

    def test_phex_layout_and_crc(self):
        patch = self.patch_file("wl_patch_mid.s")
        words = patch.phex(7)
        self.assertEqual(len(words), 548)
        self.assertEqual(words[0], 7)
        self.assertEqual(words[1], self.rom.rom_id)
        self.assertEqual(words[2], patch.count)
        image = words[36:36 + words[2]]
        cam = words[4:36]
        data = b"".join(w.to_bytes(4, "little") for w in image + cam)
        self.assertEqual(words[3], zlib.crc32(data))
        self.assertTrue(all(w == 0 for w in words[36 + words[2]:]))
        lo = words[4]
        self.assertEqual(lo & 1, 1)
        self.assertEqual(words[4 + 2 * len(patch.cam):36],
                         [0] * (32 - 2 * len(patch.cam)))
        bad = patch.phex(7, rom_id=0x12345678, corrupt_crc=True)
        self.assertEqual(bad[1], 0x12345678)
        self.assertNotEqual(bad[3], words[3])

    def test_redirect_offset_checked(self):
        length = len(self.rom.prog.labels["wl_cfg"].body)
        with self.assertRaises(cpt_asm.AsmError):
            self.patch(f"""
.redirect wl_cfg + {length} -> p
p:
    jmp wl_wait
""")


class Outputs(unittest.TestCase):

    def test_cli_outputs(self):
        with tempfile.TemporaryDirectory() as out:
            rtl = os.path.join(out, "rtl")
            os.makedirs(rtl)
            rc = cpt_asm.main(["rom", os.path.join(ROOT, "ucode", "rom.s"),
                               "--out", out, "--out-rtl", rtl])
            self.assertEqual(rc, 0)
            words = cpt_asm.read_hex(os.path.join(out, "rom.hex"), 2048)
            with open(os.path.join(rtl, "cpt_ucode_rom.sv")) as f:
                text = f.read()
            for addr, word in enumerate(words):
                if word:
                    self.assertIn(f"11'h{addr:03x}: word = 32'h{word:08x};",
                                  text)
            phex = os.path.join(out, "p.phex")
            rc = cpt_asm.main(["patch", os.path.join(ROOT, "dv", "tests",
                                                     "cases",
                                                     "wl_patch_whole.s"),
                               "-I", os.path.join(ROOT, "ucode"),
                               "--rom", os.path.join(out, "rom.sym"),
                               "--out", phex])
            self.assertEqual(rc, 0)
            with open(phex) as f:
                tokens = [t for t in f.read().split()
                          if all(c in "0123456789abcdef" for c in t)]
            self.assertEqual(len(tokens), 548)


if __name__ == "__main__":
    unittest.main()
