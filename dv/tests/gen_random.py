#!/usr/bin/env python3
"""Random control-flow program generator for the top-level tests."""

import argparse
import random
import re
import sys

from gen_pagetables import MODE_BITS

WINDOW = 32
LINE = 64
PAGE = 4096

# Register roles. Straight code writes only the scratch registers, so loop
# counters, the data state and the links survive every generated block.
DATA_POINTER = "s0"
DATA_STATE = "s1"
TOGGLE = "s2"
MAIN_COUNTERS = ["a4", "a5", "s3"]
FUNCTION_COUNTERS = ["a4", "s4"]
RECURSION_DEPTH = "s6"
ITERATION = "s7"
SCRATCH_C = ["a0", "a1", "a2", "a3"]
SCRATCH = SCRATCH_C + ["t1", "t2", "t3", "t4", "a6", "a7"]
SOURCES = SCRATCH + [DATA_STATE]
SOURCES_C = SCRATCH_C + [DATA_STATE]
COMPRESSED_REGS = {"s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5"}

# The main loop runs until minstret passes the budget. The code does not depend on
# the budget, so a seed keeps its program when only the run length changes.
DEFAULT_BUDGET = 40000
ITERATION_WORK = 10000
MAIN_CODE_LIMIT = 0x14000
BRANCH_REACH = 3800
PRIV_U = 0
PRIV_S = 1
PRIV_M = 3


class Code:
    """Assembly text that keeps the byte offset of each line from the image base."""

    def __init__(self, prefix=""):
        self.lines = []
        self.data = []
        self.pos = 0
        self.rvc = None
        self.anchors = []
        self.serial = 0
        self.prefix = prefix

    def snapshot(self):
        return (len(self.lines), len(self.data), self.pos, self.rvc, len(self.anchors), self.serial)

    def restore(self, state):
        lines, data, self.pos, self.rvc, anchors, self.serial = state
        del self.lines[lines:]
        del self.data[data:]
        del self.anchors[anchors:]

    def fresh(self, stem):
        self.serial += 1
        return f".L{self.prefix}{stem}_{self.serial}"

    def mode(self, rvc):
        if self.rvc != rvc:
            self.lines.append("  .option rvc" if rvc else "  .option norvc")
            self.rvc = rvc

    def i32(self, text, size=4):
        self.mode(False)
        self.lines.append("  " + text)
        self.pos += size

    def i16(self, text):
        self.mode(True)
        self.lines.append("  " + text)
        self.pos += 2

    def label(self, name):
        self.lines.append(f"{name}:")

    def anchor(self, what):
        # Global labels at planned offsets, checked against the linked symbols
        name = f"gen_anchor_{len(self.anchors)}"
        self.lines.append(f"  .globl {name}")
        self.lines.append(f"{name}:  # {what} at +{self.pos:#x}")
        self.anchors.append((name, self.pos))

    def halfwords(self, values):
        for value in values:
            self.lines.append(f"  .2byte {value:#06x}")
            self.pos += 2


class Generator:
    iteration_work = ITERATION_WORK

    def __init__(self, seed, budget):
        self.random = random.Random(seed)
        self.seed = seed
        self.budget = budget
        self.code = Code()
        self.leaves = []
        self.functions = []
        self.chain = []
        self.recursive = None
        self.tables = 0

    # Straight code

    def alu32(self):
        r = self.random
        rd = r.choice(SCRATCH)
        rs1 = r.choice(SOURCES)
        rs2 = r.choice(SOURCES)
        kind = r.randrange(12)
        if kind == 0:
            return f"addi {rd}, {rs1}, {r.randint(-2048, 2047)}"
        if kind == 1:
            return f"xori {rd}, {rs1}, {r.randint(-2048, 2047)}"
        if kind == 2:
            return f"andi {rd}, {rs1}, {r.randint(-2048, 2047)}"
        if kind == 3:
            return f"slli {rd}, {rs1}, {r.randint(0, 63)}"
        if kind == 4:
            return f"srli {rd}, {rs1}, {r.randint(0, 63)}"
        if kind == 5:
            return f"{r.choice(['add', 'sub', 'xor', 'or', 'and', 'addw', 'subw', 'sltu'])} {rd}, {rs1}, {rs2}"
        if kind == 6:
            return f"mul {rd}, {rs1}, {rs2}"
        if kind == 7:
            return f"lui {rd}, {r.randint(0, 0xFFFFF):#x}"
        if kind == 8:
            return f"ld {rd}, {8 * r.randrange(32)}({DATA_POINTER})"
        if kind == 9:
            return f"sd {rs1}, {8 * r.randrange(32)}({DATA_POINTER})"
        if kind == 10:
            return f"lw {rd}, {4 * r.randrange(64)}({DATA_POINTER})"
        return f"addiw {rd}, {rs1}, {r.randint(-2048, 2047)}"

    def alu16(self):
        r = self.random
        rd = r.choice(SCRATCH_C)
        rs = r.choice(SOURCES_C)
        kind = r.randrange(11)
        if kind == 0:
            return f"c.addi {rd}, {r.choice([value for value in range(-32, 32) if value])}"
        if kind == 1:
            return f"c.li {rd}, {r.randint(-32, 31)}"
        if kind == 2:
            return f"c.mv {rd}, {rs}"
        if kind == 3:
            return f"c.add {rd}, {rs}"
        if kind == 4:
            return f"{r.choice(['c.sub', 'c.xor', 'c.or', 'c.and', 'c.addw', 'c.subw'])} {rd}, {rs}"
        if kind == 5:
            return f"c.andi {rd}, {r.randint(-32, 31)}"
        if kind == 6:
            return f"{r.choice(['c.srli', 'c.srai', 'c.slli'])} {rd}, {r.randint(1, 63)}"
        if kind == 7:
            return f"c.ld {rd}, {8 * r.randrange(32)}({DATA_POINTER})"
        if kind == 8:
            return f"c.sd {rs}, {8 * r.randrange(32)}({DATA_POINTER})"
        if kind == 9:
            return f"c.lui {rd}, {r.randint(1, 31)}"
        return "c.nop"

    def one(self, compressed_percent=50):
        if self.random.randrange(100) < compressed_percent:
            self.code.i16(self.alu16())
        else:
            self.code.i32(self.alu32())

    def straight(self, count):
        compressed_percent = self.random.choice([0, 20, 50, 80, 100])
        for _ in range(count):
            self.one(compressed_percent)
        return count

    def fill_to(self, modulus, residue):
        """Executed filler up to an offset; returns the instructions it adds."""
        count = 0
        while (self.code.pos - residue) % modulus:
            gap = (residue - self.code.pos) % modulus
            self.one(100 if gap == 2 else 40)
            count += 1
        return count

    def pad_to(self, modulus, residue):
        """Bytes off the correct path up to an offset."""
        r = self.random
        values = []
        while (self.code.pos + 2 * len(values) - residue) % modulus:
            values.append(r.choice([0x0000, 0x0001, 0xFFFF, r.randrange(0x10000)]))
        self.code.halfwords(values)

    def step_state(self):
        c = self.code
        for shift, op in ((13, "slli"), (7, "srli"), (17, "slli")):
            if self.random.randrange(2):
                c.i16(f"c.mv a3, {DATA_STATE}")
                c.i16(f"c.{op} a3, {shift}")
                c.i16(f"c.xor {DATA_STATE}, a3")
            else:
                c.i32(f"{op} t1, {DATA_STATE}, {shift}")
                c.i32(f"xor {DATA_STATE}, {DATA_STATE}, t1")
        return 9

    # Conditions, as a branch mnemonic and operands, with the work to compute them

    def condition(self, counter):
        c = self.code
        r = self.random
        kind = r.choice(["data", "data", "toggle", "counter", "counter", "bias", "always", "never"])
        if kind in ("data", "bias"):
            work = self.step_state()
            mask = (1 << r.randrange(8)) if kind == "data" else r.choice([3, 7, 15])
            c.i32(f"andi a2, {DATA_STATE}, {mask}")
            return r.choice(["beqz", "bnez"]), "a2", None, work + 1
        if kind == "toggle":
            c.i32(f"xori {TOGGLE}, {TOGGLE}, 1")
            return r.choice(["beqz", "bnez"]), TOGGLE, None, 1
        if kind == "counter" and counter:
            if r.randrange(2):
                c.i32(f"andi a2, {counter}, {r.choice([1, 2, 3, 4, 7])}")
                return r.choice(["beqz", "bnez"]), "a2", None, 1
            c.i32(f"li a2, {r.randint(1, 8)}")
            return r.choice(["bltu", "bgeu"]), counter, "a2", 1
        if kind == "always":
            return r.choice(["beq", "bgeu"]), "zero", "zero", 0
        return r.choice(["bne", "bltu"]), "zero", "zero", 0

    def branch(self, sense, reg, other, target, short):
        if other is not None:
            self.code.i32(f"{sense} {reg}, {other}, {target}")
        elif short and reg in COMPRESSED_REGS and self.random.randrange(2):
            self.code.i16(f"c.{sense} {reg}, {target}")
        else:
            self.code.i32(f"{sense} {reg}, {target}")

    def jump(self, target, short):
        if short and self.random.randrange(2):
            self.code.i16(f"c.j {target}")
        else:
            self.code.i32(f"j {target}")

    # Blocks; each returns an upper bound of the instructions it runs

    def block(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        if PAGE - c.pos % PAGE < 200 and r.randrange(2):
            return self.page_straddle()
        choices = ["straight", "if", "if", "if_else", "loop", "tight_loop", "switch", "jumps", "line_straddle",
                   "end_target", "long_run"]
        if depth < 2:
            choices += ["loop", "data_loop", "call", "call"]
        if not in_function:
            choices += ["chain", "recursion", "call_table"]
        choices += self.extra_choices(in_function)

        # Try again when a block runs over the limit or the loop branch reach
        for _ in range(6):
            state = c.snapshot()
            tables = self.tables
            kind = r.choice(choices)
            if kind in ("loop", "tight_loop", "data_loop") and depth >= len(counters):
                kind = "if"
            start = c.pos
            work = getattr(self, "block_" + kind)(depth, counters, in_function, limit)
            if work is not None and work <= limit and c.pos - start < BRANCH_REACH:
                return work
            c.restore(state)
            self.tables = tables
        return self.straight(r.randint(1, 4))

    def extra_choices(self, in_function):
        return []

    def body(self, depth, counters, in_function, blocks, limit):
        work = 0
        for _ in range(blocks):
            work += self.block(depth, counters, in_function, max(limit - work, 4))
        return work

    def small_body(self):
        return self.straight(self.random.randint(0, 24))

    def block_straight(self, depth, counters, in_function, limit):
        return self.straight(self.random.randint(1, 20))

    def block_if(self, depth, counters, in_function, limit):
        counter = counters[depth - 1] if depth else None
        sense, reg, other, work = self.condition(counter)
        skip = self.code.fresh("skip")
        self.branch(sense, reg, other, skip, short=True)
        work += 1 + self.small_body()
        self.code.label(skip)
        return work

    def block_if_else(self, depth, counters, in_function, limit):
        counter = counters[depth - 1] if depth else None
        sense, reg, other, work = self.condition(counter)
        other_arm = self.code.fresh("else")
        join = self.code.fresh("join")
        self.branch(sense, reg, other, other_arm, short=True)
        then_work = self.small_body()
        self.jump(join, short=True)
        self.code.label(other_arm)
        else_work = self.small_body()
        self.code.label(join)
        return work + 2 + max(then_work, else_work)

    def loop_count(self, counter, low, high):
        c = self.code
        r = self.random
        if r.randrange(3) == 0:
            # Trip count from the data, 1 to 16
            self.step_state()
            c.i32(f"andi {counter}, {DATA_STATE}, 15")
            c.i32(f"addi {counter}, {counter}, 1")
            return 16, 11
        count = r.randint(low, high)
        if counter in COMPRESSED_REGS and count < 32 and r.randrange(2):
            c.i16(f"c.li {counter}, {count}")
        else:
            c.i32(f"li {counter}, {count}")
        return count, 1

    def loop_end(self, counter, top, short):
        if counter in COMPRESSED_REGS and self.random.randrange(2):
            self.code.i16(f"c.addi {counter}, -1")
        else:
            self.code.i32(f"addi {counter}, {counter}, -1")
        self.branch("bnez", counter, None, top, short)

    def block_loop(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        counter = counters[depth]
        trips, work = self.loop_count(counter, 2, 16 >> depth)
        if r.randrange(2):
            work += self.fill_to(WINDOW, 2 * r.randrange(16))
        top = c.fresh("loop")
        c.label(top)
        start = c.pos
        inner = self.body(depth + 1, counters, in_function, r.randint(1, 3), max(limit // trips - 2, 4))
        self.loop_end(counter, top, c.pos - start < 240)
        return work + trips * (inner + 2)

    def block_data_loop(self, depth, counters, in_function, limit):
        """A backward branch on the data, with the counter as a guard."""
        r = self.random
        c = self.code
        counter = counters[depth]
        trips, work = self.loop_count(counter, 2, 20)
        top = c.fresh("data_loop")
        leave = c.fresh("data_loop_end")
        c.label(top)
        start = c.pos
        inner = self.straight(r.randint(0, 12))
        if counter in COMPRESSED_REGS and r.randrange(2):
            c.i16(f"c.addi {counter}, -1")
        else:
            c.i32(f"addi {counter}, {counter}, -1")
        self.branch("beqz", counter, None, leave, short=True)
        inner += 2 + self.step_state()
        c.i32(f"andi a2, {DATA_STATE}, {r.choice([1, 3, 7, 15])}")
        self.branch(r.choice(["bnez", "beqz"]), "a2", None, top, c.pos - start < 240)
        c.label(leave)
        return work + trips * (inner + 2)

    def block_tight_loop(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        counter = counters[depth]
        trips, work = self.loop_count(counter, 2, 60)
        if r.randrange(2):
            work += self.fill_to(WINDOW, 2 * r.randrange(16))
        top = c.fresh("tight")
        c.label(top)
        inner = self.straight(r.randint(0, 3))
        self.loop_end(counter, top, True)
        return work + trips * (inner + 2)

    def block_switch(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        cases = r.choice([2, 4, 8])
        source = r.choice(["data", "data", "counter", "constant"])
        work = 6
        if source == "data":
            work += self.step_state()
            c.i32(f"srli t2, {DATA_STATE}, {r.randint(0, 20)}")
        elif source == "counter" and depth:
            c.i32(f"mv t2, {counters[depth - 1]}")
        else:
            c.i32(f"li t2, {r.randrange(cases)}")
        table = self.table()
        c.i32(f"andi t2, t2, {cases - 1}")
        self.table_jump(table, False)
        join = c.fresh("switch_end")
        labels = [c.fresh("case") for _ in range(cases)]
        order = list(range(cases))
        r.shuffle(order)
        total = 0
        falls = False
        for position, index in enumerate(order):
            if not falls and r.randrange(3) == 0:
                self.pad_to(LINE, r.choice([LINE - 2, WINDOW - 2, 0, 2 * r.randrange(32)]))
            c.label(labels[index])
            total += self.straight(r.randint(0, 10)) + 1
            # The last case and some others fall through to the next
            falls = position + 1 == cases or r.randrange(4) == 0
            if not falls:
                self.jump(join, short=False)
        c.label(join)
        self.table_words(table, labels)
        return work + total

    def block_jumps(self, depth, counters, in_function, limit):
        """Direct jumps through pieces laid out in shuffled order."""
        r = self.random
        c = self.code
        pieces = r.randint(2, 6)
        labels = [c.fresh("piece") for _ in range(pieces)]
        exit_label = c.fresh("pieces_end")
        order = list(range(pieces))
        r.shuffle(order)
        self.jump(labels[0], short=False)
        work = 1
        for index in order:
            if r.randrange(2):
                self.pad_to(WINDOW, 2 * r.randrange(16))
            c.label(labels[index])
            work += self.straight(r.randint(0, 8)) + 1
            self.jump(labels[index + 1] if index + 1 < pieces else exit_label, short=False)
        c.label(exit_label)
        return work

    def block_line_straddle(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        kind = r.randrange(4)
        if kind == 0:
            skip = c.fresh("skip")
            sense, reg, other, work = self.condition(counters[depth - 1] if depth else None)
            work += self.fill_to(LINE, LINE - 2)
            c.anchor("branch across a line")
            c.i32(f"{sense} {reg}, {other}, {skip}" if other else f"{sense} {reg}, {skip}")
            work += 1 + self.small_body()
            c.label(skip)
            return work
        work = self.fill_to(LINE, LINE - 2)
        if kind == 1:
            c.anchor("jump across a line")
            target = c.fresh("over")
            c.i32(f"j {target}")
            c.halfwords([r.randrange(0x10000) for _ in range(r.randint(0, 6))])
            c.label(target)
        else:
            c.anchor("32-bit instruction across a line")
            c.i32(self.alu32())
        return work + 1

    def block_end_target(self, depth, counters, in_function, limit):
        """A jump to the last parcel of a window, a line or a page."""
        r = self.random
        c = self.code
        target = c.fresh("end_target")
        c.i32(f"j {target}")
        if PAGE - c.pos % PAGE <= 256:
            self.pad_to(PAGE, PAGE - 2)
            what = "target on the last parcel of a page"
        else:
            modulus = r.choice([WINDOW, LINE])
            self.pad_to(modulus, modulus - 2)
            what = f"target on the last parcel of a {'window' if modulus == WINDOW else 'line'}"
        c.label(target)
        c.anchor(what)
        self.one(50)
        return 2 + self.straight(r.randint(0, 6))

    def page_straddle(self):
        r = self.random
        c = self.code
        work = self.fill_to(PAGE, PAGE - 2)
        if r.randrange(2):
            c.anchor("branch across a page")
            skip = c.fresh("skip")
            c.i32(f"{r.choice(['beq', 'bne'])} zero, zero, {skip}")
            work += 1 + self.small_body()
            c.label(skip)
        else:
            c.anchor("32-bit instruction across a page")
            c.i32(self.alu32())
            work += 1
        return work

    def block_long_run(self, depth, counters, in_function, limit):
        """A stream longer than 128 parcels from a jump target."""
        r = self.random
        c = self.code
        target = c.fresh("long")
        c.i32(f"j {target}")
        self.pad_to(WINDOW, 2 * r.randrange(16))
        c.label(target)
        start = c.pos
        work = 1
        if r.randrange(2):
            # Put a 32-bit instruction on the 128th parcel of the run
            while c.pos - start < 254:
                self.one(100 if 254 - (c.pos - start) == 2 else 50)
                work += 1
            c.anchor("32-bit instruction on the 128th parcel of a run")
            c.i32(self.alu32())
            return work + 1 + self.straight(r.randint(0, 40))
        return work + self.straight(r.randint(70, 200))

    # Calls and returns

    # Jump to entry t2 of a table, through ra for a call
    def table_jump(self, table, link, compressed=True):
        c = self.code
        c.i32("slli t2, t2, 3")
        c.i32(f"la t3, {table}", size=8)
        c.i32("add t2, t2, t3")
        self.table_load()
        if compressed and self.random.randrange(2):
            c.i16("c.jalr t3" if link else "c.jr t3")
        else:
            c.i32(f"jalr {'ra' if link else 'zero'}, 0(t3)")

    def table_load(self):
        self.code.i32("ld t3, 0(t2)")

    def table_words(self, table, labels):
        self.code.data.append(f"{table}:")
        self.code.data += [f"  .dword {label}" for label in labels]

    def table(self):
        name = f"gen_table_{self.tables}"
        self.tables += 1
        return name

    def call(self, function):
        r = self.random
        c = self.code
        name = function["name"]
        if function["link"] == "t0":
            c.i32(f"jal t0, {name}")
            return 1
        kind = r.randrange(4)
        if kind == 0:
            c.i32(f"jal ra, {name}")
        elif kind == 1:
            c.i32(f"call {name}", size=8)
        elif kind == 2:
            c.i32(f"la t1, {name}", size=8)
            c.i16("c.jalr t1")
        else:
            c.i32(f"la t1, {name}", size=8)
            c.i32("jalr ra, 0(t1)")
        return 3

    def block_call(self, depth, counters, in_function, limit):
        pool = [f for f in (self.leaves if in_function else self.functions + self.leaves) if f["work"] + 3 <= limit]
        if not pool:
            return None
        function = self.random.choice(pool)
        return self.call(function) + function["work"]

    def block_call_table(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        count = r.choice([2, 4])
        pool = [f for f in self.functions + self.leaves if f["link"] == "ra"]
        if not pool:
            return None
        chosen = [r.choice(pool) for _ in range(count)]
        table = self.table()
        work = self.step_state() + 7
        c.i32(f"srli t2, {DATA_STATE}, {r.randint(0, 20)}")
        c.i32(f"andi t2, t2, {count - 1}")
        self.table_jump(table, True)
        self.table_words(table, [function["name"] for function in chosen])
        return work + max(function["work"] for function in chosen)

    def block_chain(self, depth, counters, in_function, limit):
        # Enter at any depth, so some chains pass the 32 return-stack entries and some do not
        index = self.random.randrange(len(self.chain) - 20)
        return self.call(self.chain[index]) + sum(f["work"] + 3 for f in self.chain[index:])

    def block_recursion(self, depth, counters, in_function, limit):
        levels = self.random.choice([self.random.randint(2, 31), self.random.randint(32, 70)])
        self.code.i32(f"li {RECURSION_DEPTH}, {levels}")
        return 1 + self.call(self.recursive) + levels * (self.recursive["work"] + 3)

    def prologue(self, saves):
        c = self.code
        c.i32("addi sp, sp, -32")
        for index, register in enumerate(saves):
            if self.random.randrange(2):
                c.i16(f"c.sdsp {register}, {8 * index}(sp)")
            else:
                c.i32(f"sd {register}, {8 * index}(sp)")
        return 1 + len(saves)

    def epilogue(self, saves, link):
        c = self.code
        for index, register in enumerate(saves):
            if self.random.randrange(2):
                c.i16(f"c.ldsp {register}, {8 * index}(sp)")
            else:
                c.i32(f"ld {register}, {8 * index}(sp)")
        c.i32("addi sp, sp, 32")
        if self.random.randrange(2):
            c.i16(f"c.jr {link}")
        else:
            c.i32(f"jalr zero, 0({link})")
        return 2 + len(saves)

    def entry(self, name):
        if self.random.randrange(2):
            self.pad_to(WINDOW, 2 * self.random.randrange(16))
        self.code.label(name)

    def leaf(self, record):
        r = self.random
        c = self.code
        self.entry(record["name"])
        work = self.straight(r.randint(0, 12))
        if r.randrange(3) == 0:
            work += self.block_if(0, [], True, 100)
        if record["link"] == "ra" and r.randrange(2):
            c.i16("c.jr ra")
        else:
            c.i32(f"jalr zero, 0({record['link']})")
        return work + 1

    def function(self, record):
        link = record["link"]
        saves = [link, "ra" if link == "t0" else "t0", "a4", "s4"]
        self.entry(record["name"])
        work = self.prologue(saves)
        work += self.body(0, FUNCTION_COUNTERS, True, self.random.randint(1, 4), 600)
        return work + self.epilogue(saves, link)

    def chain_function(self, index):
        r = self.random
        record = self.chain[index]
        link = record["link"]
        self.entry(record["name"])
        if index + 1 == len(self.chain):
            work = self.straight(r.randint(0, 6))
            self.code.i32(f"jalr zero, 0({link})")
            return work + 1
        saves = [link, "ra" if link == "t0" else "t0"]
        work = self.prologue(saves) + self.straight(r.randint(0, 6))
        if r.randrange(3) == 0:
            work += self.block_if(0, [], True, 100)
        self.call(self.chain[index + 1])
        work += self.straight(r.randint(0, 3))
        return work + self.epilogue(saves, link)

    def recursive_function(self):
        r = self.random
        c = self.code
        name = self.recursive["name"]
        base = c.fresh("recursion_base")
        self.entry(name)
        c.i32("addi sp, sp, -16")
        c.i16("c.sdsp ra, 0(sp)")
        work = 2 + self.straight(r.randint(0, 8))
        c.i32(f"addi {RECURSION_DEPTH}, {RECURSION_DEPTH}, -1")
        c.i32(f"beqz {RECURSION_DEPTH}, {base}")
        if r.randrange(2):
            c.i32(f"jal ra, {name}")
        else:
            c.i32(f"call {name}", size=8)
        work += 3 + self.straight(r.randint(0, 4))
        c.label(base)
        c.i16("c.ldsp ra, 0(sp)")
        c.i32("addi sp, sp, 16")
        if r.randrange(2):
            c.i16("c.jr ra")
        else:
            c.i32("ret")
        return work + 3

    # Whole program

    def arguments(self):
        return f"--seed {self.seed} --budget {self.budget}"

    def includes(self):
        return ['#include "test.h"']

    def start(self):
        """Set up the stack, the trap vector, the data pointer and state and the counters."""
        c = self.code
        c.i32("la sp, _stack_top", size=8)
        c.i32("la t0, gen_fail", size=8)
        c.i32("csrw mtvec, t0")
        c.i32(f"la {DATA_POINTER}, gen_scratch", size=8)
        c.i32(f"lui {DATA_STATE}, {self.state_upper() & 0xFFFFF:#x}")
        c.i32(f"addiw {DATA_STATE}, {DATA_STATE}, {self.state - (self.state_upper() << 12)}")
        for register in [TOGGLE, RECURSION_DEPTH, ITERATION] + MAIN_COUNTERS + FUNCTION_COUNTERS:
            c.i32(f"li {register}, 0")
        c.i32("j gen_main")

    def state_upper(self):
        return (self.state + 0x800) >> 12

    def phase_start(self):
        return 0

    def read_instret(self):
        self.code.i32("csrr t1, minstret")

    def finish(self):
        self.code.i32("TEST_PASS", size=20)

    def sections(self):
        return []

    def program(self):
        r = self.random
        c = self.code
        self.state = r.randrange(1, 1 << 31)
        c.lines += [
            f"# Generated by dv/tests/gen_random.py {self.arguments()}, do not edit",
            "",
        ] + self.includes() + [
            "",
            '  .section .text.init, "ax"',
            "  .option norelax",
            "  .globl _start",
            "_start:",
        ]
        self.start()

        # Callees first, so that their cost is known where they are called
        self.leaves = [{"name": f"gen_leaf_{n}", "link": r.choice(["ra", "ra", "t0"])} for n in range(r.randint(2, 5))]
        self.functions = [{"name": f"gen_function_{n}", "link": r.choice(["ra", "ra", "t0"])}
                          for n in range(r.randint(2, 5))]
        self.chain = [{"name": f"gen_chain_{n}", "link": r.choice(["ra", "ra", "ra", "t0"])}
                      for n in range(r.randint(34, 48))]
        self.recursive = {"name": "gen_recursion", "link": "ra"}
        for record in self.leaves:
            record["work"] = self.leaf(record)
        for record in self.functions:
            record["work"] = 0
        for record in self.functions:
            record["work"] = self.function(record)
        order = list(range(len(self.chain)))
        r.shuffle(order)
        for index in order:
            self.chain[index]["work"] = self.chain_function(index)
        self.recursive["work"] = self.recursive_function()

        # Main loop, one phase an iteration in turn, until minstret passes the budget
        phases = r.choice([1, 2, 4])
        share = self.iteration_work
        table = self.table()
        self.entry("gen_main")
        c.i32(f"addi {ITERATION}, {ITERATION}, 1")
        c.i32(f"andi t2, {ITERATION}, {phases - 1}")
        self.table_jump(table, False, compressed=False)
        self.table_words(table, [f"gen_phase_{phase}" for phase in range(phases)])
        for phase in range(phases):
            self.entry(f"gen_phase_{phase}")
            top = c.pos
            work = self.phase_start()
            while work < share and c.pos - top < MAIN_CODE_LIMIT // phases:
                work += self.block(0, MAIN_COUNTERS, False, share - work)
            if phase + 1 < phases:
                c.i32("j gen_check")
        c.label("gen_check")
        self.read_instret()
        upper = (self.budget + 0x800) >> 12
        c.i32(f"lui t2, {upper:#x}")
        c.i32(f"addiw t2, t2, {self.budget - (upper << 12)}")
        c.i32("bgeu t1, t2, gen_done")
        c.i32("j gen_main")
        c.label("gen_done")
        self.finish()
        self.pad_to(4, 0)
        c.label("gen_fail")
        c.i32("TEST_FAIL 1", size=20)

        # Tables and the scratch buffer
        c.lines += ["", '  .section .rodata', "  .balign 8"] + c.data
        c.lines += ["", '  .section .bss', "  .balign 8", "gen_scratch:", "  .skip 256"]
        c.lines += self.sections()
        return "\n".join(c.lines) + "\n"


# Programs under translation. The generated code runs in S and U mode through windows of virtual
# addresses, each mapping the whole program region with one page size, and asks a machine-mode
# handler by ecall to move it to another window, to change the page tables or the ASID.
VM_AREA = 0x20000
SWAP_PAGES = (0x0000, 0x1000)
SHARED_PAGE = 0x2000
PAGE_TAIL = 0xFF8
SV48_HIGH = 0x400000000000
REGISTER_NUMBERS = {"a0": 10, "a1": 11, "a2": 12, "a3": 13}

# Registers owned by the handler: the window, then the swap, shared and other-privilege entries
WINDOW_INDEX = "s8"
SWAP_ENTRY = "s9"
SHARED_ENTRY = "s10"
CROSS_ENTRY = "s11"
SERVICE_WORK = 45
FAULT_WORK = 16
SERVICE_SWITCH = 1
SERVICE_REMAP = 2
SERVICE_ASID = 3
SERVICE_FINISH = 4
SERVICE_INSTRET = 5


def load_word(code, register, value):
    """lui and addiw of a 32-bit value, always two instructions."""
    signed = value - (1 << 32) if value & 0x80000000 else value
    upper = (signed + 0x800) >> 12
    code.i32(f"lui {register}, {upper & 0xFFFFF:#x}")
    code.i32(f"addiw {register}, {register}, {signed - (upper << 12)}")


class VmGenerator(Generator):
    iteration_work = 2500

    def __init__(self, seed, budget, base, pair_base):
        super().__init__(seed, budget)
        self.base = base
        self.pair_base = pair_base
        self.owner = seed % 2 == 0
        self.mode = "sv48" if (seed >> 1) & 1 else "sv39"
        self.asid = 2 * (seed % 1024) + 2
        high = SV48_HIGH if self.mode == "sv48" else 0
        block_2m = base & ~0x1FFFFF
        block_1g = base & ~0x3FFFFFFF
        offset_2m = base - block_2m
        self.block_2m = block_2m
        self.block_1g = block_1g
        self.offset_2m = offset_2m
        self.swap_pa = [base + VM_AREA + page for page in SWAP_PAGES]
        self.shared_pa = (base if self.owner else pair_base) + VM_AREA + SHARED_PAGE
        self.swap_va = {"s": high + 0x40800000, "u": high + 0x40A00000}
        self.shared_va = {"s": 0x40C00000, "u": 0x40E00000}

        # Name, privilege, page size, first VA of the region; window 0 is the physical one of M mode
        self.windows = [
            ("physical", PRIV_M, None, base),
            ("s_4k", PRIV_S, "4k", high + 0x40000000 + offset_2m),
            ("u_4k", PRIV_U, "4k", high + 0x40400000 + offset_2m),
            ("s_2m", PRIV_S, "2m", high + 0x80000000 + offset_2m),
            ("u_2m", PRIV_U, "2m", high + 0x80200000 + offset_2m),
            ("s_1g", PRIV_S, "1g", base + 0x100000000),
            ("u_1g", PRIV_U, "1g", base + 0x200000000),
        ]

        # Fetch targets that fault, each reached by a jump that the handler returns from
        self.probes = [
            ("invalid leaf of a 4 KB table", high + 0x40000000 + (offset_2m ^ 0x100000)),
            ("invalid entry of a 2 MB table", high + 0x41000000),
            ("invalid entry of a 1 GB table", 0x3000000000),
            ("4 KB page without X", self.swap_va["s"] + 0x1000),
            ("2 MB page without X", high + 0x41200000),
            ("1 GB page without X", 0x300000000),
            ("4 KB page without A", self.swap_va["s"] + 0x2000),
            ("table pointer outside memory", high + 0x41400000),
            ("user 4 KB page without A", self.swap_va["u"] + 0x2000),
            ("tail of the supervisor swap page", self.swap_va["s"] + PAGE_TAIL),
            ("tail of the user swap page", self.swap_va["u"] + PAGE_TAIL),
        ]
        # The data picks from 16 entries, the rarer kinds twice
        self.probes += [self.probes[index] for index in (0, 1, 2, 6, 7)]
        self.patch_sites = []
        self.swap_work = 0

    def arguments(self):
        return f"--vm --seed {self.seed} --budget {self.budget} --base {self.base:#x} --pair-base {self.pair_base:#x}"

    def includes(self):
        return ['#include "test.h"', '#include "vm_layout.h"']

    # Tables hold offsets from their own start, so that they work in every window
    def table_load(self):
        self.code.i32("ld t4, 0(t2)")
        self.code.i32("add t3, t3, t4")

    def table_words(self, table, labels):
        self.code.data.append(f"{table}:")
        self.code.data += [f"  .dword {label} - {table}" for label in labels]

    def start(self):
        r = self.random
        c = self.code
        c.i32("j gen_vm_setup")

        # Patch sites for the self-modifying stores: a 32-bit and a compressed addi, then return
        for index in range(r.randint(2, 3)):
            name = f"gen_patch_{index}"
            self.pad_to(WINDOW, 4 * r.randrange(8))
            c.label(name)
            c.i32(f"addi {r.choice(SCRATCH_C)}, {r.choice(SCRATCH_C)}, {r.randint(-2048, 2047)}")
            c.i16(f"c.addi {r.choice(SCRATCH_C)}, {r.choice([value for value in range(-32, 32) if value])}")
            c.i16("c.jr ra")
            self.patch_sites.append(name)

    def read_instret(self):
        self.code.i32(f"li a7, {SERVICE_INSTRET}")
        self.code.i32("ecall")

    def finish(self):
        self.code.i32(f"li a7, {SERVICE_FINISH}")
        self.code.i32("ecall")

    def extra_choices(self, in_function):
        kinds = ["vm_probe", "vm_probe", "vm_smc", "vm_remap", "vm_call"]
        if not in_function:
            kinds += ["vm_switch", "vm_switch"]
        return kinds

    # Blocks under translation

    def block_vm_probe(self, depth, counters, in_function, limit, from_data=None):
        r = self.random
        c = self.code
        kind = r.randrange(len(self.probes) + 4)
        work = 4
        if from_data is None:
            from_data = kind < len(self.probes) and r.randrange(2)
        if from_data:
            # Target from the data state, so that one site reaches every kind
            work += self.step_state() + 4
            c.i32(f"srli t1, {DATA_STATE}, {r.randint(0, 20)}")
            c.i32(f"andi t1, t1, {len(self.probes) - 1}")
            c.i32("slli t1, t1, 3")
            c.i32("la t2, gen_vm_probes", size=8)
            c.i32("add t1, t1, t2")
            c.i32("ld t1, 0(t1)")
        elif kind < len(self.probes):
            c.i32("la t1, gen_vm_probes", size=8)
            c.i32(f"ld t1, {8 * kind}(t1)")
        elif kind < len(self.probes) + 2:
            c.i32(f"addi t1, {CROSS_ENTRY}, 0")
        else:
            # The tail of the swap page: three compressed no-ops and a 32-bit instruction across the page end
            c.i32(f"addi t1, {SWAP_ENTRY}, {PAGE_TAIL // 2}")
            c.i32(f"addi t1, t1, {PAGE_TAIL - PAGE_TAIL // 2}")
        c.i32("jalr ra, 0(t1)")
        return work + FAULT_WORK

    def block_vm_smc(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        site = r.choice(self.patch_sites)
        destination = r.choice(SCRATCH_C)
        source = r.choice(SCRATCH_C)
        word = ((r.randint(-2048, 2047) & 0xFFF) << 20) | (REGISTER_NUMBERS[source] << 15) | \
            (REGISTER_NUMBERS[destination] << 7) | 0x13
        c.i32(f"la t1, {site}", size=8)
        load_word(c, "t2", word)
        c.i32("sw t2, 0(t1)")
        work = 5
        if r.randrange(2):
            immediate = r.choice([value for value in range(-32, 32) if value])
            half = 0x0001 | (((immediate >> 5) & 1) << 12) | (REGISTER_NUMBERS[r.choice(SCRATCH_C)] << 7) | \
                ((immediate & 31) << 2)
            load_word(c, "t2", half)
            c.i32("sh t2, 4(t1)")
            work += 3
        c.i32("fence.i")
        c.i32("jalr ra, 0(t1)")
        return work + 5

    def block_vm_remap(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        if r.randrange(2):
            c.i32(f"srli a6, {DATA_STATE}, {r.randint(0, 20)}")
        else:
            c.i32(f"li a6, {r.randrange(4)}")
        c.i32(f"li a7, {SERVICE_REMAP}")
        c.i32("ecall")
        work = 3 + SERVICE_WORK
        if r.randrange(3):
            c.i32(f"jalr ra, 0({SWAP_ENTRY})")
            work += 1 + self.swap_work
        return work

    def block_vm_call(self, depth, counters, in_function, limit):
        if self.random.randrange(2):
            self.code.i32(f"jalr ra, 0({SWAP_ENTRY})")
            return 1 + self.swap_work
        self.code.i32(f"jalr ra, 0({SHARED_ENTRY})")
        return 1 + self.shared_work

    def block_vm_switch(self, depth, counters, in_function, limit):
        r = self.random
        c = self.code
        work = 3 + SERVICE_WORK
        if r.randrange(4) == 0:
            c.i32(f"li a7, {SERVICE_ASID}")
            c.i32("ecall")
            work += 2 + SERVICE_WORK
        if r.randrange(2):
            work += self.step_state()
            c.i32(f"srli a6, {DATA_STATE}, {r.randint(0, 20)}")
        else:
            c.i32(f"li a6, {r.randrange(len(self.windows) - 1)}")
        c.i32(f"li a7, {SERVICE_SWITCH}")
        c.i32("ecall")
        return work + 1

    def phase_start(self):
        work = self.block_vm_switch(0, MAIN_COUNTERS, False, SERVICE_WORK * 3)
        self.code.i32(f"jalr ra, 0({SHARED_ENTRY})")
        work += 1 + self.shared_work
        return work + self.block_vm_probe(0, MAIN_COUNTERS, False, FAULT_WORK * 2, from_data=True)

    # Pages reached through their own mappings

    def page_code(self, prefix, source, offset, tail):
        """A leaf function at the start of a page, and the straddling tail at its end."""
        saved_code = self.code
        saved_random = self.random
        self.code = Code(prefix)
        self.random = source
        r = self.random
        c = self.code
        c.lines += [f"  .org {offset:#x}", "  .option norvc"]
        c.rvc = False
        work = self.straight(r.randint(4, 30))
        if r.randrange(2):
            # Loop on tp, which the generated code leaves alone
            trips = r.randint(2, 12)
            top = c.fresh("loop")
            c.i32(f"li tp, {trips}")
            c.label(top)
            inner = self.straight(r.randint(0, 6))
            c.i32("addi tp, tp, -1")
            self.branch("bnez", "tp", None, top, short=False)
            work += 1 + trips * (inner + 2)
        if r.randrange(2):
            c.i16("c.jr ra")
        else:
            c.i32("ret")
        work += 1
        if tail:
            c.lines.append(f"  .org {offset + PAGE_TAIL:#x}")
            c.pos = PAGE_TAIL
            for _ in range(3):
                c.i16("c.nop")

            # Only the first parcel of the straddling instruction is placed, because the next
            # physical page is the other swap page and the fetch faults on the upper half
            c.halfwords([(r.randrange(0x10000) & ~0x1C) | 0x3])
        lines = c.lines
        self.code = saved_code
        self.random = saved_random
        return lines, work

    def build_pages(self):
        seed_random = random.Random(self.seed * 7919 + 11)
        self.vm_lines = ["", '  .section .vm, "ax"']
        works = []
        for index, page in enumerate(SWAP_PAGES):
            lines, work = self.page_code(f"swap{index}_", seed_random, page, True)
            self.vm_lines += lines
            works.append(work)
        self.swap_work = max(works)

        # Both programs of a pair write the same shared page from the even seed
        shared_random = random.Random((self.seed & ~1) * 7919 + 13)
        lines, self.shared_work = self.page_code("shared_", shared_random, 0, False)
        if self.owner:
            lines[0] = f"  .org {SHARED_PAGE:#x}"
            self.vm_lines += lines
        else:
            self.vm_lines += ["", '  .section .gen_shared, "ax"'] + lines

    def program(self):
        self.build_pages()
        return super().program()

    def window_words(self, index):
        name, privilege, size, first = self.windows[index]
        if privilege == PRIV_M:
            return [0, PRIV_M << 11, 0, 0, 0]
        letter = "u" if privilege == PRIV_U else "s"
        other = index + 1 if privilege == PRIV_S else index - 1
        cross = self.windows[other][3] - self.base
        return [first - self.base, privilege << 11, self.swap_va[letter], self.shared_va[letter],
                f"gen_main + ({cross})"]

    def sections(self):
        c = self.code
        satp = (MODE_BITS[self.mode] << 60) | (self.asid << 44)
        lines = [""] + """  .section .text.init, "ax"
  .option norvc

  # Fetch faults resume after the probing jump, which must have faulted within its first 8 bytes
  .balign 4
gen_vm_trap:
  csrr t5, mcause
  li t6, CAUSE_ECALL_U
  beq t5, t6, gen_vm_ecall
  li t6, CAUSE_ECALL_S
  beq t5, t6, gen_vm_ecall
  li t6, CAUSE_FETCH_PAGE_FAULT
  beq t5, t6, gen_vm_fault
  li t6, 1
  bne t5, t6, gen_fail
gen_vm_fault:
  csrr t5, mepc
  sub t5, t5, t1
  sltiu t5, t5, 8
  beqz t5, gen_fail
  csrw mepc, ra
  mret

  # Services, by a7
gen_vm_ecall:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  li t6, SERVICE_SWITCH
  beq a7, t6, gen_vm_switch
  li t6, SERVICE_REMAP
  beq a7, t6, gen_vm_remap
  li t6, SERVICE_ASID
  beq a7, t6, gen_vm_asid
  li t6, SERVICE_INSTRET
  beq a7, t6, gen_vm_instret
  li t6, SERVICE_FINISH
  bne a7, t6, gen_fail
  TEST_PASS

  # Return minstret in t1
gen_vm_instret:
  csrr t1, minstret
  mret

  # Move the return address, stack and data pointers to window a6 % 6 + 1
gen_vm_switch:
  li t6, WINDOWS
  remu t6, a6, t6
  addi t6, t6, 1
gen_vm_move:
  la t5, gen_vm_windows
  slli gp, WINDOW_INDEX, 6
  add gp, gp, t5
  ld gp, 0(gp)
  sub sp, sp, gp
  sub s0, s0, gp
  csrr SWAP_ENTRY, mepc
  sub SWAP_ENTRY, SWAP_ENTRY, gp
  mv WINDOW_INDEX, t6
  slli gp, WINDOW_INDEX, 6
  add t5, t5, gp
  ld gp, 0(t5)
  add sp, sp, gp
  add s0, s0, gp
  add SWAP_ENTRY, SWAP_ENTRY, gp
  csrw mepc, SWAP_ENTRY
  li gp, MSTATUS_MPP_MASK
  csrc mstatus, gp
  ld gp, 8(t5)
  csrs mstatus, gp
  ld SWAP_ENTRY, 16(t5)
  ld SHARED_ENTRY, 24(t5)
  ld CROSS_ENTRY, 32(t5)
  mret

  # Toggle the ASID between the program's two, over the same tables
gen_vm_asid:
  csrr t5, satp
  li t6, 1
  slli t6, t6, SATP_ASID_SHIFT
  xor t5, t5, t6
  csrw satp, t5
  mret

  # Point both swap entries at the other page, then fence by the kind in a6 % 4
gen_vm_remap:
  li t5, PTE_SWAP_S
  ld t6, 0(t5)
  xori t6, t6, SWAP_TOGGLE
  sd t6, 0(t5)
  li t5, PTE_SWAP_U
  ld t6, 0(t5)
  xori t6, t6, SWAP_TOGGLE
  sd t6, 0(t5)
  andi t6, a6, 3
  beqz t6, gen_vm_fence_all
  li t5, 1
  beq t6, t5, gen_vm_fence_address
  li t5, 2
  beq t6, t5, gen_vm_fence_asid
  li t5, SWAP_VA_S
  li t6, ASID_FIRST
  sfence.vma t5, t6
  li t6, ASID_FIRST + 1
  sfence.vma t5, t6
  li t5, SWAP_VA_U
  li t6, ASID_FIRST
  sfence.vma t5, t6
  li t6, ASID_FIRST + 1
  sfence.vma t5, t6
  mret
gen_vm_fence_all:
  sfence.vma
  mret
gen_vm_fence_address:
  li t5, SWAP_VA_S
  sfence.vma t5, zero
  li t5, SWAP_VA_U
  sfence.vma t5, zero
  mret
gen_vm_fence_asid:
  li t6, ASID_FIRST
  sfence.vma zero, t6
  li t6, ASID_FIRST + 1
  sfence.vma zero, t6
  mret

  # Machine-mode set-up, then enter the first window
gen_vm_setup:
  la t0, gen_vm_trap
  csrw mtvec, t0
  PMP_OPEN
  la t0, gen_vm_satp
  ld t0, 0(t0)
  csrw satp, t0
  la sp, _stack_top
  la s0, gen_scratch
  li s1, STATE
  li s2, 0
  li s3, 0
  li s4, 0
  li s6, 0
  li s7, 0
  li a4, 0
  li a5, 0
  la t5, gen_main
  csrw mepc, t5
  li WINDOW_INDEX, 0
  li t6, FIRST_WINDOW
  j gen_vm_move
""".splitlines()
        equates = {
            "SERVICE_SWITCH": SERVICE_SWITCH, "SERVICE_REMAP": SERVICE_REMAP, "SERVICE_ASID": SERVICE_ASID,
            "SERVICE_FINISH": SERVICE_FINISH, "SERVICE_INSTRET": SERVICE_INSTRET, "SWAP_TOGGLE": ((self.swap_pa[0] ^ self.swap_pa[1]) >> 12) << 10,
            "SWAP_VA_S": self.swap_va["s"], "SWAP_VA_U": self.swap_va["u"], "ASID_FIRST": self.asid,
            "STATE": self.state, "WINDOWS": len(self.windows) - 1, "FIRST_WINDOW": self.random.randint(1, len(self.windows) - 1),
        }
        text = [f"  .equ {name}, {value:#x}" for name, value in equates.items()]
        registers = {"WINDOW_INDEX": WINDOW_INDEX, "SWAP_ENTRY": SWAP_ENTRY, "SHARED_ENTRY": SHARED_ENTRY,
                     "CROSS_ENTRY": CROSS_ENTRY}
        for line in lines:
            for name, register in registers.items():
                line = re.sub(rf"\b{name}\b", register, line)
            text.append(line)

        # Windows of 64 bytes, probe targets and satp
        text += ["", "  .section .rodata", "  .balign 64", "gen_vm_windows:"]
        for index in range(len(self.windows)):
            words = self.window_words(index) + [0, 0, 0]
            text += [f"  .dword {word if isinstance(word, str) else hex(word & (1 << 64) - 1)}" for word in words]
        text += ["  .balign 8", "gen_vm_probes:"]
        text += [f"  .dword {address:#x}  # {what}" for what, address in self.probes]
        text += ["gen_vm_satp:", f"  .dword {satp:#x} | PT_MAIN_PPN"]
        return text + self.vm_lines + ["  .option rvc"]

    def page_tables(self):
        """Mapping file for gen_pagetables.py."""
        lines = [f"# Generated by dv/tests/gen_random.py {self.arguments()}, do not edit",
                 f"mode {self.mode}", "table main"]
        for name, privilege, size, first in self.windows:
            flags = "rwxu" if privilege == PRIV_U else "rwx"
            if size == "4k":
                lines += [f"map main {first + page:#x} {self.base + page:#x} 4k {flags}"
                          for page in range(0, 0x100000, PAGE)]
            elif size == "2m":
                lines.append(f"map main {first - self.offset_2m:#x} {self.block_2m:#x} 2m {flags}")
            elif size == "1g":
                global_flag = "g" if privilege == PRIV_S else ""
                lines.append(f"map main {first - (self.base - self.block_1g):#x} {self.block_1g:#x} 1g "
                             f"{flags}{global_flag}")
        swap_s = self.swap_va["s"]
        swap_u = self.swap_va["u"]
        lines += [
            f"map main {swap_s:#x} {self.swap_pa[0]:#x} 4k rx",
            f"map main {swap_s + 0x1000:#x} {self.swap_pa[0]:#x} 4k r",
            f"pte main {swap_s + 0x2000:#x} 0 {((self.swap_pa[0] >> 12) << 10) | 0xB:#x}",
            f"map main {swap_u:#x} {self.swap_pa[0]:#x} 4k rxu",
            f"pte main {swap_u + 0x2000:#x} 0 {((self.swap_pa[0] >> 12) << 10) | 0x1B:#x}",
            f"map main {self.shared_va['s']:#x} {self.shared_pa:#x} 4k rx",
            f"map main {self.shared_va['u']:#x} {self.shared_pa:#x} 4k rxu",
            f"map main {self.probes[4][1]:#x} {self.block_2m:#x} 2m r",
            f"map main {self.probes[5][1]:#x} {self.block_1g:#x} 1g r",
            f"pte main {self.probes[7][1]:#x} 1 {((0x40000000 >> 12) << 10) | 1:#x}",
            f"define PTE_SWAP_S pte_pa('main', {swap_s:#x}, 0)",
            f"define PTE_SWAP_U pte_pa('main', {swap_u:#x}, 0)",
        ]
        return "\n".join(lines) + "\n"


def check(generator, symbols_path):
    symbols = {}
    with open(symbols_path) as symbols_file:
        for line in symbols_file:
            words = line.split()
            if len(words) == 3:
                symbols[words[2]] = int(words[0], 16)
    if "_image_base" not in symbols:
        print(f"{symbols_path}: no _image_base", file=sys.stderr)
        return 1
    base = symbols["_image_base"]
    errors = 0
    for name, offset in generator.code.anchors:
        found = symbols.get(name)
        if found is None or found - base != offset:
            print(f"{symbols_path}: {name} at {found if found is None else hex(found - base)}, planned {offset:#x}",
                  file=sys.stderr)
            errors += 1
    print(f"gen_random: seed {generator.seed}, {len(generator.code.anchors)} placed instructions checked, "
          f"{errors} misplaced")
    return 1 if errors or not generator.code.anchors else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--budget", type=int, default=DEFAULT_BUDGET,
                        help="instructions after which the main loop ends (default %(default)s)")
    parser.add_argument("--output", help="assembly file to write")
    parser.add_argument("--check", metavar="SYMBOLS", help="nm -n listing of the linked program to check")
    parser.add_argument("--vm", action="store_true", help="run the code in S and U mode under translation")
    parser.add_argument("--base", type=lambda text: int(text, 0), help="physical base of the program (--vm)")
    parser.add_argument("--pair-base", type=lambda text: int(text, 0),
                        help="base of the other program of the seed pair, which holds an odd seed's shared page")
    parser.add_argument("--pagetables", help="mapping file to write for gen_pagetables.py (--vm)")
    args = parser.parse_args()
    if args.vm:
        if args.base is None or args.pair_base is None:
            parser.error("--vm needs --base and --pair-base")
        generator = VmGenerator(args.seed, args.budget, args.base, args.pair_base)
    else:
        generator = Generator(args.seed, args.budget)
    text = generator.program()
    if args.output:
        with open(args.output, "w") as output:
            output.write(text)
        print(f"gen_random: seed {args.seed}, {generator.code.pos} bytes of code in {args.output}")
    if args.pagetables:
        with open(args.pagetables, "w") as output:
            output.write(generator.page_tables())
        print(f"gen_random: seed {args.seed}, {generator.mode} mappings in {args.pagetables}")
    if args.check:
        return check(generator, args.check)
    return 0


if __name__ == "__main__":
    sys.exit(main())
