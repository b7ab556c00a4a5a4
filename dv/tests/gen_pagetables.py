#!/usr/bin/env python3
"""Page table generator for the virtual-memory test programs."""

import argparse
import sys

PAGE = 4096
PT_OFFSET = 0x40000
PT_LIMIT = 0x40000
LEVELS = {"sv39": 3, "sv48": 4}
MODE_BITS = {"sv39": 8, "sv48": 9}
SIZE_LEVEL = {"4k": 0, "2m": 1, "1g": 2, "512g": 3}
FLAG_BITS = {"v": 0, "r": 1, "w": 2, "x": 3, "u": 4, "g": 5, "a": 6, "d": 7}


class SpecError(Exception):
    pass


class Tables:
    def __init__(self, base):
        self.base = base
        self.pt_base = base + PT_OFFSET
        self.mode = None
        self.pages = []
        self.roots = {}
        self.defines = []

    def new_page(self):
        if (len(self.pages) + 1) * PAGE > PT_LIMIT:
            raise SpecError("page table area full")
        self.pages.append([0] * 512)
        return len(self.pages) - 1

    def page_pa(self, index):
        return self.pt_base + index * PAGE

    def table_pa(self, name):
        if name not in self.roots:
            raise SpecError(f"unknown table {name}")
        return self.page_pa(self.roots[name])

    def evaluate(self, text):
        scope = {"base": self.base, "pt_base": self.pt_base, "table_pa": self.table_pa, "pte_pa": self.pte_pa}
        try:
            return int(eval(text, {"__builtins__": {}}, scope))
        except SpecError:
            raise
        except Exception as error:
            raise SpecError(f"bad expression '{text}': {error}")

    def pte_pa(self, name, va, level):
        # Address of the entry at LEVEL on the walk of VA, through tables that exist
        if name not in self.roots:
            raise SpecError(f"unknown table {name}")
        page = self.roots[name]
        for current in range(LEVELS[self.mode] - 1, level, -1):
            pte = self.pages[page][self.vpn(va, current)]
            if not pte & 1 or pte & 0xE:
                raise SpecError(f"no table at level {current - 1} on the walk of {va:#x}")
            page = (((pte >> 10) << 12) - self.pt_base) // PAGE
        return self.page_pa(page) + 8 * self.vpn(va, level)

    def vpn(self, va, level):
        return (va >> (12 + 9 * level)) & 0x1FF

    def check_va(self, va):
        levels = LEVELS[self.mode]
        width = 12 + 9 * levels
        top = va >> (width - 1)
        if top not in (0, (1 << (64 - width + 1)) - 1):
            raise SpecError(f"VA {va:#x} is not sign-extended for {self.mode}")

    def walk_to(self, root, va, level):
        # Create the intermediate tables down to the level of the entry
        page = self.roots[root]
        for current in range(LEVELS[self.mode] - 1, level, -1):
            index = self.vpn(va, current)
            pte = self.pages[page][index]
            if pte & 1 and pte & 0xE:
                raise SpecError(f"VA {va:#x} runs into a leaf at level {current}")
            if not pte & 1:
                child = self.new_page()
                self.pages[page][index] = ((self.page_pa(child) >> 12) << 10) | 1
                page = child
            else:
                page = (((pte >> 10) << 12) - self.pt_base) // PAGE
        return page

    def map(self, root, va, pa, level, flags):
        if level >= LEVELS[self.mode]:
            raise SpecError(f"level {level} does not exist in {self.mode}")
        span = 1 << (12 + 9 * level)
        if va % span or pa % span:
            raise SpecError(f"mapping {va:#x} -> {pa:#x} not aligned to its page size")
        self.check_va(va)
        page = self.walk_to(root, va, level)
        index = self.vpn(va, level)
        if self.pages[page][index]:
            raise SpecError(f"VA {va:#x} mapped twice in {root}")
        bits = (1 << FLAG_BITS["v"]) | (1 << FLAG_BITS["a"])
        for letter in flags:
            if letter not in FLAG_BITS:
                raise SpecError(f"unknown flag {letter}")
            bits |= 1 << FLAG_BITS[letter]
        if bits & (1 << FLAG_BITS["w"]):
            bits |= 1 << FLAG_BITS["d"]
        self.pages[page][index] = ((pa >> 12) << 10) | bits

    def raw(self, root, va, level, value):
        self.check_va(va)
        page = self.walk_to(root, va, level)
        index = self.vpn(va, level)
        if self.pages[page][index]:
            raise SpecError(f"raw PTE for VA {va:#x} overwrites an entry")
        self.pages[page][index] = value


# Mapping file, one directive a line:
#   mode sv39|sv48
#   table NAME                    root table, placed in the order given
#   map TABLE VA PA SIZE FLAGS    SIZE 4k, 2m, 1g or 512g; FLAGS from rwxug (V and A added)
#   pte TABLE VA LEVEL VALUE      raw PTE at LEVEL on the walk of VA
#   define NAME EXPR              constant for the header
# VA, PA and EXPR are Python expressions over base, pt_base, table_pa(NAME) and
# pte_pa(NAME, VA, LEVEL), the address of an entry that the lines above created.
# The linker places .pagetables at the program base plus 0x40000, so every table
# address is known here and Spike and the testbench walk the same bytes.
def parse(path, base):
    tables = Tables(base)
    with open(path) as handle:
        lines = handle.readlines()
    for number, line in enumerate(lines, 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        try:
            keyword = words[0]
            if keyword == "mode":
                if tables.mode or words[1] not in LEVELS:
                    raise SpecError("mode given twice or unknown")
                tables.mode = words[1]
            elif tables.mode is None:
                raise SpecError("mode must come first")
            elif keyword == "table":
                tables.roots[words[1]] = tables.new_page()
            elif keyword == "map":
                if len(words) != 6 or words[4] not in SIZE_LEVEL:
                    raise SpecError("map TABLE VA PA SIZE FLAGS")
                tables.map(words[1], tables.evaluate(words[2]), tables.evaluate(words[3]),
                           SIZE_LEVEL[words[4]], words[5])
            elif keyword == "pte":
                tables.raw(words[1], tables.evaluate(words[2]), int(words[3]),
                           tables.evaluate(words[4]))
            elif keyword == "define":
                tables.defines.append((words[1], tables.evaluate(" ".join(words[2:]))))
            else:
                raise SpecError(f"unknown directive {keyword}")
        except (SpecError, IndexError, KeyError) as error:
            raise SpecError(f"{path}:{number}: {error}")
    return tables


def write_asm(tables, path):
    with open(path, "w") as out:
        out.write("# Generated page tables\n")
        out.write("  .section .pagetables, \"a\"\n")
        out.write("  .balign 4096\n")
        out.write("  .globl _pagetables_start\n")
        out.write("_pagetables_start:\n")
        names = {index: name for name, index in tables.roots.items()}
        for index, page in enumerate(tables.pages):
            if index in names:
                out.write(f"  .globl pt_{names[index]}\n")
                out.write(f"pt_{names[index]}:\n")
            for entry in range(0, 512, 4):
                words = ", ".join(f"{value:#018x}" for value in page[entry:entry + 4])
                out.write(f"  .dword {words}\n")


def write_header(tables, path):
    with open(path, "w") as out:
        out.write("/* Generated page table constants */\n")
        out.write(f"#define SATP_MODE {MODE_BITS[tables.mode]}\n")
        for name, index in tables.roots.items():
            out.write(f"#define PT_{name.upper()}_PPN {tables.page_pa(index) >> 12:#x}\n")
        for name, value in tables.defines:
            out.write(f"#define {name} {value:#x}\n")


def main():
    parser = argparse.ArgumentParser(description="Build Sv39/Sv48 page tables for a test program")
    parser.add_argument("spec")
    parser.add_argument("--base", required=True, type=lambda text: int(text, 0))
    parser.add_argument("--asm", required=True)
    parser.add_argument("--header", required=True)
    args = parser.parse_args()
    try:
        tables = parse(args.spec, args.base)
    except SpecError as error:
        print(f"gen_pagetables: {error}", file=sys.stderr)
        return 1
    write_asm(tables, args.asm)
    write_header(tables, args.header)
    print(f"gen_pagetables: {args.spec}: {len(tables.pages)} table pages at {tables.pt_base:#x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
