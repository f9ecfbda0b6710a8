#!/usr/bin/env python3
"""Spike commit log to testbench trace"""

import argparse
import re
import struct
import sys

PT_LOAD = 1
SHT_SYMTAB = 2
LINK_REGISTERS = (1, 5)
WORD_BYTES = 8

COMMIT = re.compile(r"core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
INTEGER_WRITE = re.compile(r"x(\d+)$")
FLOAT_WRITE = re.compile(r"f(\d+)$")
CSR_WRITE = re.compile(r"c\d+_\w+$")
HEX = re.compile(r"0x[0-9a-f]+$")

KINDS = ("conditional", "taken", "jal", "jalr", "calls", "returns", "indirect")


class TraceError(Exception):
    pass


def read_elf(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{path}: not a little-endian ELF64 file")

    (phoff, shoff) = struct.unpack_from("<QQ", data, 0x20)
    (phentsize, phnum, shentsize, shnum) = struct.unpack_from("<HHHH", data, 0x36)

    # Collect file-backed load segments
    segments = []
    for index in range(phnum):
        (kind, _, offset, vaddr, _, filesz, _, _) = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + index * phentsize)
        if kind == PT_LOAD and filesz > 0:
            segments.append((vaddr, data[offset:offset + filesz]))

    # Collect symbols
    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + index * shentsize)
                for index in range(shnum)]
    symbols = {}
    for section in sections:
        if section[1] != SHT_SYMTAB:
            continue
        strtab = sections[section[6]]
        for offset in range(section[4], section[4] + section[5], section[9]):
            (name, _, _, _, value, _) = struct.unpack_from("<IBBHQQ", data, offset)
            start = strtab[4] + name
            end = data.index(b"\0", start)
            symbols[data[start:end].decode()] = value

    if not segments:
        raise TraceError(f"{path}: no loadable segment")
    return segments, symbols


def build_image(segments):
    base = min(vaddr for vaddr, _ in segments) & ~(WORD_BYTES - 1)
    end = max(vaddr + len(body) for vaddr, body in segments)
    end = (end + WORD_BYTES - 1) & ~(WORD_BYTES - 1)
    image = bytearray(end - base)
    for vaddr, body in segments:
        image[vaddr - base:vaddr - base + len(body)] = body
    return base, image


def parse_writes(fields, line_number):
    registers = []
    stores = []
    index = 0
    while index < len(fields):
        name = fields[index]
        if name == "mem":
            if index + 1 >= len(fields) or not HEX.match(fields[index + 1]):
                raise TraceError(f"log line {line_number}: bad memory field")
            address = int(fields[index + 1], 16)
            if index + 2 < len(fields) and HEX.match(fields[index + 2]):
                stores.append((address, int(fields[index + 2], 16)))
                index += 3
            else:
                index += 2
            continue
        if index + 1 >= len(fields) or not HEX.match(fields[index + 1]):
            raise TraceError(f"log line {line_number}: no value for '{name}'")
        match = INTEGER_WRITE.match(name)
        if match:
            if int(match.group(1)) != 0:
                registers.append(int(match.group(1)))
        elif FLOAT_WRITE.match(name):
            registers.append(32 + int(FLOAT_WRITE.match(name).group(1)))
        elif not CSR_WRITE.match(name):
            raise TraceError(f"log line {line_number}: unknown field '{name}'")
        index += 2
    if len(registers) > 1:
        raise TraceError(f"log line {line_number}: several register writes")
    return (registers[0] if registers else -1), stores


def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def classify(word, length):
    """Return (kind, rd, rs1, offset) for a control transfer, or None"""
    if length == 4:
        opcode = word & 0x7F
        rd = bits(word, 11, 7)
        rs1 = bits(word, 19, 15)
        if opcode == 0x63:
            offset = (bits(word, 31, 31) << 12 | bits(word, 7, 7) << 11
                      | bits(word, 30, 25) << 5 | bits(word, 11, 8) << 1)
            return ("conditional", 0, 0, signed(offset, 13))
        if opcode == 0x6F:
            offset = (bits(word, 31, 31) << 20 | bits(word, 19, 12) << 12
                      | bits(word, 20, 20) << 11 | bits(word, 30, 21) << 1)
            return ("jal", rd, 0, signed(offset, 21))
        if opcode == 0x67:
            return ("jalr", rd, rs1, None)
        return None

    quadrant = bits(word, 1, 0)
    funct3 = bits(word, 15, 13)
    if quadrant == 1 and funct3 == 0b101:
        offset = (bits(word, 12, 12) << 11 | bits(word, 8, 8) << 10
                  | bits(word, 10, 9) << 8 | bits(word, 6, 6) << 7
                  | bits(word, 7, 7) << 6 | bits(word, 2, 2) << 5
                  | bits(word, 11, 11) << 4 | bits(word, 5, 3) << 1)
        return ("jal", 0, 0, signed(offset, 12))
    if quadrant == 1 and funct3 in (0b110, 0b111):
        offset = (bits(word, 12, 12) << 8 | bits(word, 6, 5) << 6
                  | bits(word, 2, 2) << 5 | bits(word, 11, 10) << 3
                  | bits(word, 4, 3) << 1)
        return ("conditional", 0, 0, signed(offset, 9))
    if quadrant == 2 and funct3 == 0b100:
        rs1 = bits(word, 11, 7)
        rs2 = bits(word, 6, 2)
        if rs1 != 0 and rs2 == 0:
            return ("jalr", bits(word, 12, 12), rs1, None)
    return None


def check_flow(decoded, pc, length, next_pc):
    """Return False when the next PC cannot follow this instruction"""
    if decoded is None:
        return next_pc == pc + length
    (kind, _, _, offset) = decoded
    if kind == "conditional":
        return next_pc in (pc + length, pc + offset)
    if kind == "jal":
        return next_pc == pc + offset
    return True


def count_branch(counts, decoded, pc, length, next_pc):
    if decoded is None:
        return
    (kind, rd, rs1, _) = decoded
    counts[kind] += 1
    if kind == "conditional":
        if next_pc != pc + length:
            counts["taken"] += 1
        return

    # Follow the return-address hints of the ISA
    call = rd in LINK_REGISTERS
    ret = kind == "jalr" and rs1 in LINK_REGISTERS and not (call and rd == rs1)
    if call:
        counts["calls"] += 1
    if ret:
        counts["returns"] += 1
    if kind == "jalr" and not call and not ret:
        counts["indirect"] += 1


def convert(arguments):
    segments, symbols = read_elf(arguments.elf)
    for name in ("tohost", "halt"):
        if name not in symbols:
            raise TraceError(f"{arguments.elf}: no symbol '{name}'")
    tohost = symbols["tohost"]
    halt = symbols["halt"]
    base, image = build_image(segments)

    records = []
    skipped = 0
    exit_value = None
    reached_exit = False

    # Read the commit log up to the exit loop
    with open(arguments.log, "r", encoding="ascii", errors="replace") as log:
        for line_number, line in enumerate(log, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            match = COMMIT.match(line)
            if not match:
                raise TraceError(f"log line {line_number}: cannot parse '{line[:80]}'")
            pc = int(match.group(2), 16)
            text = match.group(3)
            if len(text) not in (4, 8):
                raise TraceError(f"log line {line_number}: bad instruction '{text}'")
            word = int(text, 16)
            length = len(text) // 2
            rd, stores = parse_writes(match.group(4).split(), line_number)

            # Drop the boot ROM ahead of the program
            inside = base <= pc and pc + length <= base + len(image)
            if not records and not inside:
                skipped += 1
                continue
            if not inside:
                raise TraceError(f"log line {line_number}: pc {pc:#x} outside the image")

            # Compare the retired word with the image
            stored = int.from_bytes(image[pc - base:pc - base + length], "little")
            if stored != word:
                raise TraceError(f"log line {line_number}: pc {pc:#x} retired "
                                 f"{word:#x} but the image holds {stored:#x}")

            for address, value in stores:
                if address == tohost:
                    exit_value = value
            records.append((pc, word, length, rd))
            if pc == halt:
                reached_exit = True
                break

    # Check the exit
    if not reached_exit:
        raise TraceError(f"trace never reaches the exit loop at {halt:#x}")
    if exit_value is None:
        raise TraceError("no store to tohost before the exit loop")
    if exit_value != 1:
        raise TraceError(f"program exited with code {exit_value >> 1}")
    count = len(records)
    if not arguments.min_count <= count <= arguments.max_count:
        raise TraceError(f"{count} instructions, outside {arguments.min_count} "
                         f"to {arguments.max_count}")

    # Check the control flow and count control transfers
    counts = dict.fromkeys(KINDS, 0)
    for index, (pc, word, length, _) in enumerate(records[:-1]):
        decoded = classify(word, length)
        next_pc = records[index + 1][0]
        if not check_flow(decoded, pc, length, next_pc):
            raise TraceError(f"instruction {index}: pc {next_pc:#x} cannot follow {pc:#x}")
        count_branch(counts, decoded, pc, length, next_pc)

    # Count the exit loop, which jumps to itself
    (pc, word, length, _) = records[-1]
    count_branch(counts, classify(word, length), pc, length, halt)

    # Write the trace
    with open(arguments.trace, "w", encoding="ascii") as trace:
        trace.write(f"# program {arguments.name}\n")
        trace.write(f"# image base {base:016x}\n")
        trace.write(f"# instructions {count}\n")
        trace.write("# pc insn length rd\n")
        for pc, word, length, rd in records:
            trace.write(f"{pc:016x} {word:08x} {length} {rd}\n")

    # Write the image
    with open(arguments.image, "w", encoding="ascii") as hexfile:
        hexfile.write(f"// {arguments.name} image, base {base:016x}, "
                      f"{len(image) // WORD_BYTES} little-endian 64-bit words\n")
        for offset in range(0, len(image), WORD_BYTES):
            hexfile.write(f"{int.from_bytes(image[offset:offset + WORD_BYTES], 'little'):016x}\n")

    summary = " ".join(f"{kind}={counts[kind]}" for kind in KINDS)
    print(f"{arguments.name}: instructions={count} {summary} boot={skipped}")
    if arguments.stats:
        with open(arguments.stats, "w", encoding="ascii") as stats:
            stats.write(f"name={arguments.name} instructions={count} {summary}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--image", required=True)
    parser.add_argument("--stats")
    parser.add_argument("--min-count", type=int, default=20000)
    parser.add_argument("--max-count", type=int, default=150000)
    arguments = parser.parse_args()

    try:
        convert(arguments)
    except (OSError, TraceError) as error:
        print(f"trace_convert: {arguments.name}: FAIL: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
