#!/usr/bin/env python3
# RVC expansion cross-check against the GNU disassembler
#
# Usage: rvc_objdump_check.py DUMP [SAMPLES]
#
# DUMP is the table that the predecode testbench writes with +rvc_dump=FILE (one line per
# compressed parcel: parcel and expanded word in hex). A sample of it is assembled twice with
# riscv64-unknown-elf-as -march=rv64gc, as the parcel and as its expansion at the same address,
# and both are disassembled. The compressed text, rewritten into its base form, must equal the
# text of the expansion. This is a one-time check and is not part of the regression.

import os
import random
import re
import subprocess
import sys
import tempfile

AS = "riscv64-unknown-elf-as"
OBJDUMP = "riscv64-unknown-elf-objdump"

# Compressed mnemonic to base mnemonic and operand rewrite
SAME_OPERANDS = {
    "c.lw": "lw", "c.ld": "ld", "c.fld": "fld", "c.sw": "sw", "c.sd": "sd", "c.fsd": "fsd",
    "c.lwsp": "lw", "c.ldsp": "ld", "c.fldsp": "fld", "c.swsp": "sw", "c.sdsp": "sd",
    "c.fsdsp": "fsd", "c.lui": "lui", "c.addi4spn": "addi",
}
TWO_TO_THREE = {
    "c.addi": "addi", "c.addiw": "addiw", "c.addi16sp": "addi", "c.slli": "slli",
    "c.srli": "srli", "c.srai": "srai", "c.andi": "andi", "c.sub": "sub", "c.xor": "xor",
    "c.or": "or", "c.and": "and", "c.subw": "subw", "c.addw": "addw", "c.add": "add",
}

# Reserved by the RVC chapter although the disassembler decodes them
SPEC_RESERVED = [
    ("c.addi16sp with zero immediate", lambda p: p == 0x6101),
    ("c.lui with zero immediate", lambda p: (p & 0xf07f) == 0x6001),
    ("c.addi4spn with zero immediate", lambda p: (p & 0xffe3) == 0x0000),
    ("c.lwsp or c.ldsp to x0", lambda p: (p & 0xcf83) == 0x4002),
    ("c.addiw to x0", lambda p: (p & 0xef83) == 0x2001),
    ("c.jr x0", lambda p: p == 0x8002),
]


def rewrite(mnemonic, operands):
    """Base form of a compressed disassembly, or None for a reserved parcel."""
    if mnemonic in ("c.unimp", ".insn", "unimp") or not mnemonic.startswith("c."):
        return None
    if mnemonic in SAME_OPERANDS:
        return SAME_OPERANDS[mnemonic], operands
    if mnemonic in TWO_TO_THREE:
        return TWO_TO_THREE[mnemonic], [operands[0], operands[0], operands[1]]
    if mnemonic in ("c.slli64", "c.srli64", "c.srai64"):
        return mnemonic[2:6], [operands[0], operands[0], "0"]
    if mnemonic == "c.nop":
        return "addi", ["zero", "zero", operands[0] if operands else "0"]
    if mnemonic == "c.li":
        return "addi", [operands[0], "zero", operands[1]]
    if mnemonic == "c.mv":
        return "add", [operands[0], "zero", operands[1]]
    if mnemonic == "c.j":
        return "jal", ["zero", operands[0]]
    if mnemonic == "c.beqz":
        return "beq", [operands[0], "zero", operands[1]]
    if mnemonic == "c.bnez":
        return "bne", [operands[0], "zero", operands[1]]
    if mnemonic == "c.jr":
        return "jalr", ["zero", "0(%s)" % operands[0]]
    if mnemonic == "c.jalr":
        return "jalr", ["ra", "0(%s)" % operands[0]]
    if mnemonic == "c.ebreak":
        return "ebreak", []
    raise ValueError("no rewrite for %s" % mnemonic)


def number(operand):
    """Write a plain immediate in decimal, so that 0x0 and 0 compare equal."""
    if re.fullmatch(r"-?(0x[0-9a-f]+|[0-9]+)", operand):
        return str(int(operand, 0))
    return operand


def disassemble(directives, workdir, name):
    source = os.path.join(workdir, name + ".s")
    obj = os.path.join(workdir, name + ".o")
    with open(source, "w") as f:
        f.write(".text\n" + "\n".join(directives) + "\n")
    subprocess.run([AS, "-march=rv64gc", source, "-o", obj], check=True)
    text = subprocess.run([OBJDUMP, "-d", "-M", "no-aliases", obj], check=True,
                          capture_output=True, text=True).stdout
    lines = {}
    for line in text.splitlines():
        match = re.match(r"\s*([0-9a-f]+):\s+[0-9a-f]+\s+(\S+)\s*(.*)$", line)
        if not match:
            continue
        operands = re.sub(r"\s*(<[^>]*>|#.*)", "", match.group(3)).strip()
        lines[int(match.group(1), 16)] = (match.group(2),
                                          [number(o) for o in operands.split(",") if o])
    return lines


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: rvc_objdump_check.py DUMP [SAMPLES]")
    samples = int(sys.argv[2]) if len(sys.argv) > 2 else 4000

    # Read the table
    table = {}
    with open(sys.argv[1]) as f:
        for line in f:
            parcel, word = line.split()
            table[int(parcel, 16)] = int(word, 16)
    print("read %d expansions" % len(table))

    # Draw the sample, every transfer and reserved corner included
    chosen = set(random.Random(1).sample(sorted(table), min(samples, len(table))))
    chosen |= {p for p in table if (p & 0xe003) in (0x8002, 0x9002)}
    chosen |= {p for p in table if any(rule(p) for _, rule in SPEC_RESERVED)}
    chosen = sorted(chosen)
    print("checking %d parcels" % len(chosen))

    with tempfile.TemporaryDirectory() as workdir:
        short = disassemble([".org %d\n.insn 2, 0x%04x" % (4 * i, p) for i, p in enumerate(chosen)],
                            workdir, "compressed")
        long_directives = []
        for i, p in enumerate(chosen):
            if table[p] & 3 == 3:
                long_directives.append(".org %d\n.insn 4, 0x%08x" % (4 * i, table[p]))
        full = disassemble(long_directives, workdir, "expanded")

    agree = 0
    lenient = {}
    mismatches = []
    for i, p in enumerate(chosen):
        address = 4 * i
        reserved_by_rtl = table[p] == p
        expected = rewrite(*short[address])
        reserved_by_spec = [name for name, rule in SPEC_RESERVED if rule(p)]
        if expected is None or reserved_by_spec:
            if reserved_by_rtl:
                agree += 1
                if expected is not None:
                    lenient.setdefault(reserved_by_spec[0], []).append(p)
            else:
                mismatches.append("%04x: reserved, expansion %08x" % (p, table[p]))
            continue
        if reserved_by_rtl:
            mismatches.append("%04x: %s %s, expansion left it reserved"
                              % (p, short[address][0], ",".join(short[address][1])))
            continue
        got = full.get(address)
        if got is not None and (got[0], got[1]) == (expected[0], expected[1]):
            agree += 1
        else:
            mismatches.append("%04x: %s %s -> expected %s %s, expansion %08x is %s"
                              % (p, short[address][0], ",".join(short[address][1]), expected[0],
                                 ",".join(expected[1]), table[p], got))

    for name, parcels in sorted(lenient.items()):
        print("disassembler decodes %d parcels that are reserved (%s), e.g. %04x"
              % (len(parcels), name, parcels[0]))
    for line in mismatches[:20]:
        print("MISMATCH " + line)
    print("%d passed, %d failed" % (agree, len(mismatches)))
    sys.exit(1 if mismatches else 0)


if __name__ == "__main__":
    main()
