#!/usr/bin/env python3
# ============================================================================
# wd_trace_gen.py  Spike commit log to testbench trace
# ============================================================================
"""Turn a Spike --log-commits log into a trace the testbench reads.

Trace lines (hex unless noted):
  # ...                                        comment
  M <address> <doubleword>                     initial memory, read before written
  I <pc> <bits> <class> <op> <rd> <rs1> <rs2> <imm> <size> <signed> <fp>
    <rd value> <address> <memory value>        one retired instruction
imm is signed decimal, size is log2 bytes, fp marks an FP rd (or FP store
data), memory value is the raw loaded or stored bytes, zero-extended.
"""

import argparse
import re
import sys

SP, GP, TP, S0 = 2, 3, 4, 8


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def sext(value, width):
    sign = 1 << (width - 1)
    return (value & (sign - 1)) - (value & sign)


# ----------------------------------------------------------------------------
# Decode
# ----------------------------------------------------------------------------
# Each decode returns (class, op, rd, rs1, rs2, imm, size, signed, fp).

LOAD_OPS = {0: ("lb", 0, 1), 1: ("lh", 1, 1), 2: ("lw", 2, 1), 3: ("ld", 3, 1),
            4: ("lbu", 0, 0), 5: ("lhu", 1, 0), 6: ("lwu", 2, 0)}
STORE_OPS = {0: ("sb", 0), 1: ("sh", 1), 2: ("sw", 2), 3: ("sd", 3)}
BRANCH_OPS = {0: "beq", 1: "bne", 4: "blt", 5: "bge", 6: "bltu", 7: "bgeu"}
OP_IMM = {0: "addi", 2: "slti", 3: "sltiu", 4: "xori", 6: "ori", 7: "andi"}
OP_REG = {(0, 0): "add", (0, 0x20): "sub", (1, 0): "sll", (2, 0): "slt", (3, 0): "sltu",
          (4, 0): "xor", (5, 0): "srl", (5, 0x20): "sra", (6, 0): "or", (7, 0): "and"}
OP_MUL = {0: "mul", 1: "mulh", 2: "mulhsu", 3: "mulhu", 4: "div", 5: "divu", 6: "rem",
          7: "remu"}
OP_REG_W = {(0, 0): "addw", (0, 0x20): "subw", (1, 0): "sllw", (5, 0): "srlw",
            (5, 0x20): "sraw"}
OP_MUL_W = {0: "mulw", 4: "divw", 5: "divuw", 6: "remw", 7: "remuw"}
AMO_OPS = {0x00: "amoadd", 0x01: "amoswap", 0x02: "lr", 0x03: "sc", 0x04: "amoxor",
           0x08: "amoor", 0x0c: "amoand", 0x10: "amomin", 0x14: "amomax",
           0x18: "amominu", 0x1c: "amomaxu"}
CSR_OPS = {1: "csrrw", 2: "csrrs", 3: "csrrc", 5: "csrrwi", 6: "csrrsi", 7: "csrrci"}

# FP ops writing an integer rd
FP_TO_INT = {0x50, 0x51, 0x60, 0x61, 0x70, 0x71}


def decode32(insn):
    opcode = bits(insn, 6, 0)
    rd, rs1, rs2 = bits(insn, 11, 7), bits(insn, 19, 15), bits(insn, 24, 20)
    funct3, funct7 = bits(insn, 14, 12), bits(insn, 31, 25)
    imm_i = sext(bits(insn, 31, 20), 12)
    imm_s = sext((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12)
    imm_b = sext((bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                 (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1), 13)
    imm_u = sext(insn & 0xfffff000, 32)
    imm_j = sext((bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                 (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1), 21)

    if opcode == 0x03 and funct3 in LOAD_OPS:
        name, size, signed = LOAD_OPS[funct3]
        return ("load", name, rd, rs1, 0, imm_i, size, signed, 0)
    if opcode == 0x07 and funct3 in (2, 3):
        return ("load", "flw" if funct3 == 2 else "fld", rd, rs1, 0, imm_i, funct3, 0, 1)
    if opcode == 0x23 and funct3 in STORE_OPS:
        name, size = STORE_OPS[funct3]
        return ("store", name, 0, rs1, rs2, imm_s, size, 0, 0)
    if opcode == 0x27 and funct3 in (2, 3):
        return ("store", "fsw" if funct3 == 2 else "fsd", 0, rs1, rs2, imm_s, funct3, 0, 1)
    if opcode == 0x13:
        if funct3 == 1:
            return ("alu", "slli", rd, rs1, 0, bits(insn, 25, 20), 0, 0, 0)
        if funct3 == 5:
            name = "srai" if bits(insn, 30, 30) else "srli"
            return ("alu", name, rd, rs1, 0, bits(insn, 25, 20), 0, 0, 0)
        return ("alu", OP_IMM[funct3], rd, rs1, 0, imm_i, 0, 0, 0)
    if opcode == 0x1b:
        if funct3 == 0:
            return ("alu", "addiw", rd, rs1, 0, imm_i, 0, 0, 0)
        if funct3 == 1:
            return ("alu", "slliw", rd, rs1, 0, rs2, 0, 0, 0)
        if funct3 == 5:
            return ("alu", "sraiw" if bits(insn, 30, 30) else "srliw", rd, rs1, 0, rs2, 0, 0, 0)
    if opcode == 0x33:
        if funct7 == 1:
            return ("muldiv", OP_MUL[funct3], rd, rs1, rs2, 0, 0, 0, 0)
        if (funct3, funct7) in OP_REG:
            return ("alu", OP_REG[(funct3, funct7)], rd, rs1, rs2, 0, 0, 0, 0)
    if opcode == 0x3b:
        if funct7 == 1 and funct3 in OP_MUL_W:
            return ("muldiv", OP_MUL_W[funct3], rd, rs1, rs2, 0, 0, 0, 0)
        if (funct3, funct7) in OP_REG_W:
            return ("alu", OP_REG_W[(funct3, funct7)], rd, rs1, rs2, 0, 0, 0, 0)
    if opcode == 0x37:
        return ("alu", "lui", rd, 0, 0, imm_u, 0, 0, 0)
    if opcode == 0x17:
        return ("alu", "auipc", rd, 0, 0, imm_u, 0, 0, 0)
    if opcode == 0x6f:
        return ("jump", "jal", rd, 0, 0, imm_j, 0, 0, 0)
    if opcode == 0x67 and funct3 == 0:
        return ("jump", "jalr", rd, rs1, 0, imm_i, 0, 0, 0)
    if opcode == 0x63 and funct3 in BRANCH_OPS:
        return ("branch", BRANCH_OPS[funct3], 0, rs1, rs2, imm_b, 0, 0, 0)
    if opcode == 0x2f and funct3 in (2, 3) and bits(insn, 31, 27) in AMO_OPS:
        name = AMO_OPS[bits(insn, 31, 27)] + (".w" if funct3 == 2 else ".d")
        klass = name.split(".")[0] if name[:2] in ("lr", "sc") else "amo"
        return (klass, name, rd, rs1, 0 if klass == "lr" else rs2, 0, funct3, 1, 0)
    if opcode == 0x0f:
        return ("fence", "fence.i" if funct3 == 1 else "fence", 0, 0, 0, 0, 0, 0, 0)
    if opcode == 0x73:
        if funct3 in CSR_OPS:
            source = rs1 if funct3 < 4 else 0
            imm = bits(insn, 31, 20) if funct3 < 4 else (bits(insn, 31, 20) << 5) | rs1
            return ("csr", CSR_OPS[funct3], rd, source, 0, imm, 0, 0, 0)
        if funct7 == 0x09:
            return ("system", "sfence.vma", 0, rs1, rs2, 0, 0, 0, 0)
        names = {0x000: "ecall", 0x001: "ebreak", 0x302: "mret", 0x102: "sret", 0x105: "wfi"}
        return ("system", names.get(bits(insn, 31, 20), "system"), 0, 0, 0, 0, 0, 0, 0)
    if opcode in (0x43, 0x47, 0x4b, 0x4f):
        return ("fpu", "fmadd", rd, rs1, rs2, 0, 0, 0, 1)
    if opcode == 0x53:
        if funct7 in FP_TO_INT:
            return ("fpu", "fp2int", rd, rs1, rs2, 0, 0, 0, 0)
        return ("fpu", "fpop", rd, rs1, rs2, 0, 0, 0, 1)
    raise ValueError("cannot decode %08x" % insn)


def expand16(half):
    """Expand an RV64C instruction into the fields of its 32-bit form."""
    quadrant, funct3 = bits(half, 1, 0), bits(half, 15, 13)
    rd_full, rs2_full = bits(half, 11, 7), bits(half, 6, 2)
    rd_short, rs2_short = 8 + bits(half, 4, 2), 8 + bits(half, 9, 7)
    imm6 = sext((bits(half, 12, 12) << 5) | bits(half, 6, 2), 6)
    uimm_d = (bits(half, 12, 10) << 3) | (bits(half, 6, 5) << 6)
    uimm_w = (bits(half, 12, 10) << 3) | (bits(half, 6, 6) << 2) | (bits(half, 5, 5) << 6)

    if quadrant == 0:
        if funct3 == 0:
            nzuimm = ((bits(half, 12, 11) << 4) | (bits(half, 10, 7) << 6) |
                      (bits(half, 6, 6) << 2) | (bits(half, 5, 5) << 3))
            return ("alu", "addi", rd_short, SP, 0, nzuimm, 0, 0, 0)
        table = {1: ("load", "fld", 3, uimm_d, 1), 2: ("load", "lw", 2, uimm_w, 0),
                 3: ("load", "ld", 3, uimm_d, 0), 5: ("store", "fsd", 3, uimm_d, 1),
                 6: ("store", "sw", 2, uimm_w, 0), 7: ("store", "sd", 3, uimm_d, 0)}
        klass, name, size, imm, fp = table[funct3]
        if klass == "load":
            return (klass, name, rd_short, rs2_short, 0, imm, size, 0 if fp else 1, fp)
        return (klass, name, 0, rs2_short, rd_short, imm, size, 0, fp)

    if quadrant == 1:
        if funct3 == 0:
            return ("alu", "addi", rd_full, rd_full, 0, imm6, 0, 0, 0)
        if funct3 == 1:
            return ("alu", "addiw", rd_full, rd_full, 0, imm6, 0, 0, 0)
        if funct3 == 2:
            return ("alu", "addi", rd_full, 0, 0, imm6, 0, 0, 0)
        if funct3 == 3:
            if rd_full == SP:
                imm = sext((bits(half, 12, 12) << 9) | (bits(half, 4, 3) << 7) |
                           (bits(half, 5, 5) << 6) | (bits(half, 2, 2) << 5) |
                           (bits(half, 6, 6) << 4), 10)
                return ("alu", "addi", SP, SP, 0, imm, 0, 0, 0)
            return ("alu", "lui", rd_full, 0, 0, imm6 << 12, 0, 0, 0)
        if funct3 == 4:
            rd = rs2_short
            kind = bits(half, 11, 10)
            shamt = (bits(half, 12, 12) << 5) | bits(half, 6, 2)
            if kind == 0:
                return ("alu", "srli", rd, rd, 0, shamt, 0, 0, 0)
            if kind == 1:
                return ("alu", "srai", rd, rd, 0, shamt, 0, 0, 0)
            if kind == 2:
                return ("alu", "andi", rd, rd, 0, imm6, 0, 0, 0)
            names = ["sub", "xor", "or", "and", "subw", "addw", None, None]
            name = names[(bits(half, 12, 12) << 2) | bits(half, 6, 5)]
            return ("alu", name, rd, rd, rd_short, 0, 0, 0, 0)
        if funct3 == 5:
            imm = sext((bits(half, 12, 12) << 11) | (bits(half, 8, 8) << 10) |
                       (bits(half, 10, 9) << 8) | (bits(half, 6, 6) << 7) |
                       (bits(half, 7, 7) << 6) | (bits(half, 2, 2) << 5) |
                       (bits(half, 11, 11) << 4) | (bits(half, 5, 3) << 1), 12)
            return ("jump", "jal", 0, 0, 0, imm, 0, 0, 0)
        imm = sext((bits(half, 12, 12) << 8) | (bits(half, 6, 5) << 6) |
                   (bits(half, 2, 2) << 5) | (bits(half, 11, 10) << 3) |
                   (bits(half, 4, 3) << 1), 9)
        return ("branch", "beq" if funct3 == 6 else "bne", 0, rs2_short, 0, imm, 0, 0, 0)

    if funct3 == 0:
        shamt = (bits(half, 12, 12) << 5) | bits(half, 6, 2)
        return ("alu", "slli", rd_full, rd_full, 0, shamt, 0, 0, 0)
    if funct3 in (1, 3):
        imm = (bits(half, 12, 12) << 5) | (bits(half, 6, 5) << 3) | (bits(half, 4, 2) << 6)
        name = "fld" if funct3 == 1 else "ld"
        return ("load", name, rd_full, SP, 0, imm, 3, 0 if funct3 == 1 else 1, 1 if funct3 == 1 else 0)
    if funct3 == 2:
        imm = (bits(half, 12, 12) << 5) | (bits(half, 6, 4) << 2) | (bits(half, 3, 2) << 6)
        return ("load", "lw", rd_full, SP, 0, imm, 2, 1, 0)
    if funct3 == 4:
        high = bits(half, 12, 12)
        if high == 0 and rs2_full == 0:
            return ("jump", "jalr", 0, rd_full, 0, 0, 0, 0, 0)
        if high == 0:
            return ("alu", "add", rd_full, 0, rs2_full, 0, 0, 0, 0)
        if rd_full == 0 and rs2_full == 0:
            return ("system", "ebreak", 0, 0, 0, 0, 0, 0, 0)
        if rs2_full == 0:
            return ("jump", "jalr", 1, rd_full, 0, 0, 0, 0, 0)
        return ("alu", "add", rd_full, rd_full, rs2_full, 0, 0, 0, 0)
    if funct3 in (5, 7):
        imm = (bits(half, 12, 10) << 3) | (bits(half, 9, 7) << 6)
        name = "fsd" if funct3 == 5 else "sd"
        return ("store", name, 0, SP, rs2_full, imm, 3, 0, 1 if funct3 == 5 else 0)
    imm = (bits(half, 12, 9) << 2) | (bits(half, 8, 7) << 6)
    return ("store", "sw", 0, SP, rs2_full, imm, 2, 0, 0)


def decode(insn, length):
    return expand16(insn) if length == 2 else decode32(insn)


# ----------------------------------------------------------------------------
# Commit log
# ----------------------------------------------------------------------------

LINE = re.compile(r"core\s+\d+:\s+\d\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")


def parse_log(path, stop_address):
    """Yield (pc, bits, length, writes, memory accesses) per retired instruction."""
    with open(path) as log:
        for text in log:
            match = LINE.match(text.strip())
            if not match:
                continue
            pc = int(match.group(1), 16)
            insn_text = match.group(2)
            tokens = match.group(3).split()
            writes = {}
            accesses = []
            index = 0
            while index < len(tokens):
                token = tokens[index]
                if token == "mem":
                    address = int(tokens[index + 1], 16)
                    value = None
                    if index + 2 < len(tokens) and tokens[index + 2].startswith("0x"):
                        value = int(tokens[index + 2], 16)
                        index += 1
                    accesses.append((address, value))
                    index += 2
                elif re.fullmatch(r"[xf]\d+", token):
                    writes[token] = int(tokens[index + 1], 16)
                    index += 2
                else:
                    index += 2
            if stop_address is not None and any(a == stop_address for a, v in accesses if v is not None):
                return
            yield pc, int(insn_text, 16), len(insn_text) // 2, writes, accesses


# ----------------------------------------------------------------------------
# Trace
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log")
    parser.add_argument("trace")
    parser.add_argument("--start", type=lambda text: int(text, 0), default=0x80000000)
    parser.add_argument("--stop-store", type=lambda text: int(text, 0))
    parser.add_argument("--command", default="", help="command line recorded in the trace")
    arguments = parser.parse_args()

    lines = []
    initial = {}
    written = set()
    base_counts = {"sp": 0, "s0": 0, "gp": 0, "tp": 0, "other": 0}
    store_counts = dict(base_counts)
    started = False

    for pc, insn, length, writes, accesses in parse_log(arguments.log, arguments.stop_store):
        if not started and pc != arguments.start:
            continue
        started = True
        klass, op, rd, rs1, rs2, imm, size, signed, fp = decode(insn, length)
        rd_value = writes.get(("f" if fp and klass != "store" else "x") + str(rd), 0)
        if klass in ("store",) or rd == 0 and not fp:
            rd_value = 0
        address = memory_value = 0
        if klass in ("load", "store", "amo", "lr", "sc"):
            if not accesses:
                raise SystemExit("memory op without an access at pc %x" % pc)
            address = accesses[0][0]
            width = 1 << size
            mask = (1 << (8 * width)) - 1
            stored = [value for _, value in accesses if value is not None]
            if klass in ("store", "sc"):
                memory_value = stored[0] & mask if stored else 0
            else:
                if rd == 0 and not fp:
                    raise SystemExit("load to x0 at pc %x has no logged value" % pc)
                memory_value = writes.get(("f" if fp else "x") + str(rd), 0) & mask
                for offset in range(width):
                    byte_address = address + offset
                    byte = (memory_value >> (8 * offset)) & 0xff
                    if byte_address in written:
                        continue
                    if initial.setdefault(byte_address, byte) != byte:
                        raise SystemExit("inconsistent first read at %x" % byte_address)
            if klass != "load":
                stored_at = [a for a, v in accesses if v is not None]
                for start in stored_at:
                    written.update(range(start, start + width))
            counts = base_counts if klass == "load" else store_counts
            name = {SP: "sp", S0: "s0", GP: "gp", TP: "tp"}.get(rs1, "other")
            counts[name] += 1
        lines.append("I %x %x %s %s %d %d %d %d %d %d %d %x %x %x" %
                     (pc, insn, klass, op, rd, rs1, rs2, imm, size, signed, fp,
                      rd_value & ((1 << 64) - 1), address, memory_value))

    if not lines:
        raise SystemExit("no instructions found from %x" % arguments.start)

    words = {}
    for byte_address, byte in initial.items():
        word = byte_address & ~7
        words[word] = words.get(word, 0) | (byte << (8 * (byte_address & 7)))

    with open(arguments.trace, "w") as trace:
        trace.write("# generated by %s; do not edit\n" % (arguments.command or " ".join(sys.argv)))
        trace.write("# instructions %d loads %s stores %s\n" % (
            len(lines),
            " ".join("%s %d" % item for item in base_counts.items()),
            " ".join("%s %d" % item for item in store_counts.items())))
        for word in sorted(words):
            trace.write("M %x %x\n" % (word, words[word]))
        trace.write("\n".join(lines) + "\n")

    total = sum(base_counts.values())
    print("%-28s %6d instr %5d loads  sp %5d  s0 %5d  gp %4d  tp %4d  other %5d" % (
        arguments.trace.split("/")[-1], len(lines), total, base_counts["sp"], base_counts["s0"],
        base_counts["gp"], base_counts["tp"], base_counts["other"]))


if __name__ == "__main__":
    main()
