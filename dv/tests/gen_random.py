#!/usr/bin/env python3
"""Random control-flow program generator for the top-level tests."""

import argparse
import random
import sys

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


class Code:
    """Assembly text that keeps the byte offset of each line from the image base."""

    def __init__(self):
        self.lines = []
        self.data = []
        self.pos = 0
        self.rvc = None
        self.anchors = []
        self.serial = 0

    def snapshot(self):
        return (len(self.lines), len(self.data), self.pos, self.rvc, len(self.anchors), self.serial)

    def restore(self, state):
        lines, data, self.pos, self.rvc, anchors, self.serial = state
        del self.lines[lines:]
        del self.data[data:]
        del self.anchors[anchors:]

    def fresh(self, stem):
        self.serial += 1
        return f".L{stem}_{self.serial}"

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
        c.i32("slli t2, t2, 3")
        c.i32(f"la t3, {table}", size=8)
        c.i32("add t2, t2, t3")
        c.i32("ld t3, 0(t2)")
        if r.randrange(2):
            c.i16("c.jr t3")
        else:
            c.i32("jalr zero, 0(t3)")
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
        c.data.append(f"{table}:")
        c.data += [f"  .dword {label}" for label in labels]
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
        c.i32("slli t2, t2, 3")
        c.i32(f"la t3, {table}", size=8)
        c.i32("add t2, t2, t3")
        c.i32("ld t3, 0(t2)")
        if r.randrange(2):
            c.i16("c.jalr t3")
        else:
            c.i32("jalr ra, 0(t3)")
        c.data.append(f"{table}:")
        c.data += [f"  .dword {function['name']}" for function in chosen]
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

    def program(self):
        r = self.random
        c = self.code
        c.lines += [
            f"# Generated by dv/tests/gen_random.py --seed {self.seed} --budget {self.budget}, do not edit",
            "",
            '#include "test.h"',
            "",
            '  .section .text.init, "ax"',
            "  .option norelax",
            "  .globl _start",
            "_start:",
        ]

        # Set up the stack, the trap vector, the data pointer and state and the counters
        c.i32("la sp, _stack_top", size=8)
        c.i32("la t0, gen_fail", size=8)
        c.i32("csrw mtvec, t0")
        c.i32(f"la {DATA_POINTER}, gen_scratch", size=8)
        state = r.randrange(1, 1 << 31)
        upper = (state + 0x800) >> 12
        c.i32(f"lui {DATA_STATE}, {upper & 0xFFFFF:#x}")
        c.i32(f"addiw {DATA_STATE}, {DATA_STATE}, {state - (upper << 12)}")
        for register in [TOGGLE, RECURSION_DEPTH, ITERATION] + MAIN_COUNTERS + FUNCTION_COUNTERS:
            c.i32(f"li {register}, 0")
        c.i32("j gen_main")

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
        share = ITERATION_WORK
        table = self.table()
        self.entry("gen_main")
        c.i32(f"addi {ITERATION}, {ITERATION}, 1")
        c.i32(f"andi t2, {ITERATION}, {phases - 1}")
        c.i32("slli t2, t2, 3")
        c.i32(f"la t3, {table}", size=8)
        c.i32("add t2, t2, t3")
        c.i32("ld t3, 0(t2)")
        c.i32("jalr zero, 0(t3)")
        c.data.append(f"{table}:")
        c.data += [f"  .dword gen_phase_{phase}" for phase in range(phases)]
        for phase in range(phases):
            self.entry(f"gen_phase_{phase}")
            top = c.pos
            work = 0
            while work < share and c.pos - top < MAIN_CODE_LIMIT // phases:
                work += self.block(0, MAIN_COUNTERS, False, share - work)
            if phase + 1 < phases:
                c.i32("j gen_check")
        c.label("gen_check")
        c.i32("csrr t1, minstret")
        upper = (self.budget + 0x800) >> 12
        c.i32(f"lui t2, {upper:#x}")
        c.i32(f"addiw t2, t2, {self.budget - (upper << 12)}")
        c.i32("bgeu t1, t2, gen_done")
        c.i32("j gen_main")
        c.label("gen_done")
        c.i32("TEST_PASS", size=20)
        self.pad_to(4, 0)
        c.label("gen_fail")
        c.i32("TEST_FAIL 1", size=20)

        # Tables and the scratch buffer
        c.lines += ["", '  .section .rodata', "  .balign 8"] + c.data
        c.lines += ["", '  .section .bss', "  .balign 8", "gen_scratch:", "  .skip 256"]
        return "\n".join(c.lines) + "\n"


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
    args = parser.parse_args()
    generator = Generator(args.seed, args.budget)
    text = generator.program()
    if args.output:
        with open(args.output, "w") as output:
            output.write(text)
        print(f"gen_random: seed {args.seed}, {generator.code.pos} bytes of code in {args.output}")
    if args.check:
        return check(generator, args.check)
    return 0


if __name__ == "__main__":
    sys.exit(main())
