#!/usr/bin/env python3
# =============================================================================
# make_trace.py : memory trace from a Spike commit log
# =============================================================================

import argparse
import struct
import sys

AMO_NAMES = {
    0b00001: "amoswap",
    0b00000: "amoadd",
    0b00100: "amoxor",
    0b01100: "amoand",
    0b01000: "amoor",
    0b10000: "amomin",
    0b10100: "amomax",
    0b11000: "amominu",
    0b11100: "amomaxu",
}
LOAD_SIZES = {0: (1, "s"), 1: (2, "s"), 2: (4, "s"), 3: (8, "s"), 4: (1, "u"), 5: (2, "u"), 6: (4, "u")}
MASK64 = (1 << 64) - 1


class TraceError(Exception):
    pass


# -----------------------------------------------------------------------------
# ELF image
# -----------------------------------------------------------------------------

def read_elf(path):
    with open(path, "rb") as f:
        blob = f.read()
    if blob[:4] != b"\x7fELF" or blob[4] != 2 or blob[5] != 1:
        raise TraceError(f"{path} is not a little-endian ELF64 file")
    phoff, = struct.unpack_from("<Q", blob, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", blob, 0x36)
    shoff, = struct.unpack_from("<Q", blob, 0x28)
    shentsize, shnum, shstrndx = struct.unpack_from("<HHH", blob, 0x3A)

    image = {}
    text = None
    for i in range(phnum):
        p_type, p_flags, p_offset, p_vaddr, _, p_filesz, p_memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", blob, phoff + i * phentsize)
        if p_type != 1:
            continue
        for k in range(p_memsz):
            image[p_vaddr + k] = blob[p_offset + k] if k < p_filesz else 0
        if p_flags & 1:
            text = (p_vaddr, p_vaddr + p_memsz)
    if text is None:
        raise TraceError(f"{path} has no executable segment")

    # Symbols, for the address of tohost
    symbols = {}
    sections = [struct.unpack_from("<IIQQQQIIQQ", blob, shoff + i * shentsize) for i in range(shnum)]
    for sh in sections:
        if sh[1] != 2:
            continue
        strtab = sections[sh[6]]
        for k in range(sh[5] // 24):
            st_name, _, _, _, st_value, _ = struct.unpack_from("<IBBHQQ", blob, sh[4] + k * 24)
            start = strtab[4] + st_name
            name = blob[start:blob.index(b"\0", start)].decode()
            symbols[name] = st_value
    if "tohost" not in symbols:
        raise TraceError(f"{path} has no tohost symbol")
    return image, text, symbols["tohost"]


# -----------------------------------------------------------------------------
# Commit log
# -----------------------------------------------------------------------------

def parse_line(line, number):
    fields = line.split()
    if len(fields) < 5 or fields[0] != "core" or not fields[4].startswith("(0x"):
        raise TraceError(f"log line {number} not understood: {line.strip()}")
    pc = int(fields[3], 16)
    insn = int(fields[4][1:-1], 16)
    writes = {}
    reads = []
    stores = []
    rest = fields[5:]
    i = 0
    while i < len(rest):
        token = rest[i]
        if token == "mem":
            address = int(rest[i + 1], 16)
            if i + 2 < len(rest) and rest[i + 2].startswith("0x"):
                stores.append((address, int(rest[i + 2], 16)))
                i += 3
            else:
                reads.append(address)
                i += 2
        elif token[0] in "xfc" and i + 1 < len(rest) and rest[i + 1].startswith("0x"):
            writes[token] = int(rest[i + 1], 16)
            i += 2
        else:
            raise TraceError(f"log line {number}: token '{token}' not understood")
    return pc, insn, writes, reads, stores


def sext(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & MASK64


def extend(value, size, kind):
    if size == 8:
        return value & MASK64
    if kind == "u":
        return value & ((1 << (8 * size)) - 1)
    return sext(value, 8 * size)


def amo_new(name, old, operand, size):
    bits = 8 * size
    mask = (1 << bits) - 1
    a, b = old & mask, operand & mask
    sa, sb = sext(a, bits), sext(b, bits)
    signed = lambda v: v - (1 << 64) if v >> 63 else v
    table = {
        "amoswap": b,
        "amoadd": a + b,
        "amoxor": a ^ b,
        "amoand": a & b,
        "amoor": a | b,
        "amomin": a if signed(sa) < signed(sb) else b,
        "amomax": a if signed(sa) > signed(sb) else b,
        "amominu": a if a < b else b,
        "amomaxu": a if a > b else b,
    }
    return table[name] & mask


class Memory:

    def __init__(self, image):
        self.image = image
        self.data = {}

    def read(self, address, size):
        return sum(self.data.get(address + k, self.image.get(address + k, 0)) << (8 * k)
                   for k in range(size))

    def write(self, address, value, size):
        for k in range(size):
            self.data[address + k] = (value >> (8 * k)) & 0xFF


def aq_rl(insn):
    return {0: "-", 1: "rl", 2: "aq", 3: "aqrl"}[(insn >> 25) & 3]


# -----------------------------------------------------------------------------
# Trace
# -----------------------------------------------------------------------------

def make_trace(elf_path, log_path):
    image, text, tohost = read_elf(elf_path)
    memory = Memory(image)
    regs = [0] * 32
    records = []
    finished = False

    with open(log_path) as log:
        for number, line in enumerate(log, 1):
            if not line.strip():
                continue
            pc, insn, writes, reads, stores = parse_line(line, number)
            in_program = text[0] <= pc < text[1]
            if in_program and insn & 3 != 3:
                raise TraceError(f"log line {number}: compressed instruction at {pc:x}")
            opcode = insn & 0x7F
            funct3 = (insn >> 12) & 7
            rd = (insn >> 7) & 31
            rs1 = regs[(insn >> 15) & 31]
            rs2 = regs[(insn >> 20) & 31]
            rd_value = writes.get(f"x{rd}")
            record = None

            # Loads
            if in_program and opcode == 0x03:
                size, kind = LOAD_SIZES[funct3]
                address = (rs1 + sext(insn >> 20, 12)) & MASK64
                expected = extend(memory.read(address, size), size, kind)
                if reads != [address] or rd == 0 or rd_value != expected:
                    raise TraceError(f"log line {number}: load does not match the memory image")
                record = ("load", pc, size, kind, address, 0, rd_value, 0)

            # Stores, up to the exit request
            elif in_program and opcode == 0x23:
                size = 1 << funct3
                address = (rs1 + sext(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)) & MASK64
                data = rs2 & ((1 << (8 * size)) - 1)
                if stores != [(address, data)]:
                    raise TraceError(f"log line {number}: store does not match its registers")
                if address == tohost:
                    finished = True
                    break
                memory.write(address, data, size)
                record = ("store", pc, size, "-", address, data, 0, data)

            # LR, SC and AMOs
            elif in_program and opcode == 0x2F:
                size = 4 if funct3 == 2 else 8
                funct5 = insn >> 27
                address = rs1
                data = rs2 & ((1 << (8 * size)) - 1)
                old = memory.read(address, size)
                if funct5 == 0b00010:
                    if reads != [address] or rd_value != sext(old, 8 * size):
                        raise TraceError(f"log line {number}: LR does not match the memory image")
                    record = ("lr", pc, size, aq_rl(insn), address, 0, rd_value, 0)
                elif funct5 == 0b00011:
                    success = rd_value == 0
                    if rd_value not in (0, 1) or (stores == [(address, data)]) != success:
                        raise TraceError(f"log line {number}: SC result and write disagree")
                    if success:
                        memory.write(address, data, size)
                    record = ("sc", pc, size, aq_rl(insn), address, data, rd_value,
                              data if success else 0)
                elif funct5 in AMO_NAMES:
                    name = AMO_NAMES[funct5]
                    new = amo_new(name, old, data, size)
                    value = sext(old, 8 * size)
                    if (rd != 0 and rd_value != value) or stores != [(address, new)]:
                        raise TraceError(f"log line {number}: AMO does not match the memory image")
                    memory.write(address, new, size)
                    record = (name, pc, size, aq_rl(insn), address, data, value, new)
                else:
                    raise TraceError(f"log line {number}: unknown atomic {insn:08x}")

            # Fences
            elif in_program and opcode == 0x0F:
                if funct3 == 1:
                    record = ("fence.i", pc, 0, "-", 0, 0, 0, 0)
                elif funct3 == 0:
                    pred = (insn >> 24) & 15
                    succ = (insn >> 20) & 15
                    kind = "fence.tso" if insn >> 28 == 8 else "fence"
                    record = (kind, pc, 0, f"{pred:x}.{succ:x}", 0, 0, 0, 0)

            elif in_program and (reads or stores):
                raise TraceError(f"log line {number}: memory access by {insn:08x} not decoded")

            if record is not None:
                records.append(record)
            for name, value in writes.items():
                if name.startswith("x") and name != "x0":
                    regs[int(name[1:])] = value

    if not finished:
        raise TraceError("the log ends before the program wrote tohost")

    # Initial doublewords of every doubleword the trace touches
    touched = sorted({r[4] & ~7 for r in records if r[2] != 0})
    initial = [(a, Memory(image).read(a, 8)) for a in touched]
    return records, initial


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--source", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    try:
        records, initial = make_trace(args.elf, args.log)
    except TraceError as error:
        sys.exit(f"make_trace.py: {error}")

    name = args.out.rsplit("/", 1)[-1]
    with open(args.out, "w") as out:
        out.write(f"# {name} : memory trace of {args.source} under Spike\n")
        out.write("# Generated by make_trace.py from the Spike commit log, do not edit.\n")
        out.write("# init address doubleword\n")
        out.write("# kind pc bytes attribute address data value written\n")
        for address, value in initial:
            out.write(f"init {address:016x} {value:016x}\n")
        for kind, pc, size, attr, address, data, value, written in records:
            out.write(f"{kind} {pc:016x} {size} {attr} {address:016x} {data:016x} "
                      f"{value:016x} {written:016x}\n")
    print(f"{args.out}: {len(records)} operations, {len(initial)} initial doublewords")


if __name__ == "__main__":
    main()
