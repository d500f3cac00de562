#!/usr/bin/env python3
"""Assembler for the vector unit's instruction set, one instruction per line."""

import re
import sys

OPCODES = {
    "NOP": 0x00, "END": 0x01, "LOOP": 0x02,
    "SLI": 0x08, "SADD": 0x09, "SSUB": 0x0A, "SADDI": 0x0B, "SSHLI": 0x0C, "SSHRI": 0x0D,
    "VLD": 0x10, "VST": 0x11,
    "VADD": 0x20, "VSUB": 0x21, "VMUL": 0x22, "VFMA": 0x23, "VMIN": 0x24, "VMAX": 0x25,
    "VCMPLT": 0x26, "VCMPLE": 0x27, "VCMPEQ": 0x28, "VSEL": 0x29, "VBCS": 0x2A, "VBCI": 0x2B,
    "VCVTBF": 0x30, "VCVTF": 0x31,
    "VEXP2": 0x38, "VRCP": 0x39, "VRSQRT": 0x3A,
    "VRSUM": 0x40, "VRMAX": 0x41,
}

# Operand fields of each mnemonic: r<field> is a register, i an immediate
OPERANDS = {
    "NOP": "", "END": "",
    "LOOP": "s:ra i",
    "SLI": "s:rd i",
    "SADD": "s:rd s:ra s:rb", "SSUB": "s:rd s:ra s:rb",
    "SADDI": "s:rd s:ra i", "SSHLI": "s:rd s:ra i", "SSHRI": "s:rd s:ra i",
    "VLD": "v:rd s:ra s:rb i", "VST": "v:rd s:ra s:rb i",
    "VADD": "v:rd v:ra v:rb", "VSUB": "v:rd v:ra v:rb", "VMUL": "v:rd v:ra v:rb",
    "VFMA": "v:rd v:ra v:rb v:rc",
    "VMIN": "v:rd v:ra v:rb", "VMAX": "v:rd v:ra v:rb",
    "VCMPLT": "v:rd v:ra v:rb", "VCMPLE": "v:rd v:ra v:rb", "VCMPEQ": "v:rd v:ra v:rb",
    "VSEL": "v:rd v:ra v:rb v:rc",
    "VBCS": "v:rd s:ra", "VBCI": "v:rd i",
    "VCVTBF": "v:rd v:ra", "VCVTF": "v:rd v:ra i",
    "VEXP2": "v:rd v:ra", "VRCP": "v:rd v:ra", "VRSQRT": "v:rd v:ra",
    "VRSUM": "v:rd v:ra s:rb", "VRMAX": "v:rd v:ra s:rb",
}

FIELD_SHIFT = {"rd": 16, "ra": 20, "rb": 24, "rc": 28}


class AsmError(Exception):
    pass


def encode(op, bf16=0, rd=0, ra=0, rb=0, rc=0, imm=0):
    return ((imm & 0xFFFFFFFF) << 32) | (rc << 28) | (rb << 24) | (ra << 20) | (rd << 16) | \
        (bf16 << 8) | op


def parse_int(text):
    return int(text.replace("_", ""), 0)


def assemble_line(line):
    """Instruction word of one source line, or None for a blank or comment line."""
    line = line.split(";")[0].strip()
    if not line:
        return None
    if line.startswith(".word"):
        return parse_int(line.split()[1]) & ((1 << 64) - 1)
    parts = line.split(None, 1)
    mnemonic = parts[0].upper()
    bf16 = 0
    if mnemonic.endswith(".B"):
        bf16 = 1
        mnemonic = mnemonic[:-2]
    if mnemonic not in OPCODES:
        raise AsmError("unknown mnemonic: %s" % line)
    args = [a.strip() for a in parts[1].split(",")] if len(parts) > 1 else []
    spec = OPERANDS[mnemonic].split()
    if len(args) != len(spec):
        raise AsmError("%s takes %d operands: %s" % (mnemonic, len(spec), line))
    fields = {"rd": 0, "ra": 0, "rb": 0, "rc": 0, "imm": 0}
    for arg, kind in zip(args, spec):
        if kind == "i":
            fields["imm"] = parse_int(arg)
            continue
        bank, field = kind.split(":")
        match = re.fullmatch(r"([sv])(\d+)", arg.lower())
        if not match or match.group(1) != bank or int(match.group(2)) > 15:
            raise AsmError("bad register %s in: %s" % (arg, line))
        fields[field] = int(match.group(2))
    return encode(OPCODES[mnemonic], bf16, fields["rd"], fields["ra"], fields["rb"],
                  fields["rc"], fields["imm"])


def assemble(text):
    words = []
    for number, line in enumerate(text.splitlines(), 1):
        try:
            word = assemble_line(line)
        except (AsmError, ValueError) as error:
            raise AsmError("line %d: %s" % (number, error))
        if word is not None:
            words.append(word)
    return words


def main():
    source = open(sys.argv[1]).read() if len(sys.argv) > 1 else sys.stdin.read()
    for word in assemble(source):
        print("%016x" % word)


if __name__ == "__main__":
    main()
