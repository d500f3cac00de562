# Descriptor layouts against the struct declarations of the shared package
import os
import random
import re

import pytest

from czn_model import desc

PACKAGE = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "common", "czn_pkg.sv")

TYPE_WIDTHS = {"logic": 1, "sem_ref_t": 16, "pack_e": 2, "status_e": 8, "desc_sync_t": 64, "desc_ctrl_t": 64}


def package_source():
    with open(PACKAGE) as handle:
        return handle.read()


def localparams(source):
    params = {}
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", source):
        try:
            params[name] = eval(value, {}, dict(params))
        except (NameError, SyntaxError):
            continue
    return params


def struct_fields(source, name):
    match = re.search(r"typedef\s+struct\s+packed\s*\{([^{}]*)\}\s*" + name + r"\s*;", source, re.S)
    assert match, name
    params = localparams(source)
    fields = []
    for line in match.group(1).splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        decl = re.fullmatch(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+);", line)
        assert decl, line
        base, ranges, field = decl.groups()
        bits = TYPE_WIDTHS[base]
        for hi, lo in re.findall(r"\[([^:\]]+):([^\]]+)\]", ranges):
            bits *= eval(hi, {}, params) - eval(lo, {}, params) + 1
        fields.append((field, bits))
    return fields


def flatten_vector_params(fields):
    out = []
    for name, bits in fields:
        if name == "param":
            out += [("param" + str(i), 32) for i in range(7, -1, -1)]
        else:
            out.append((name, bits))
    return out


@pytest.mark.parametrize(
    "table,struct",
    [
        (desc.SEM_REF, "sem_ref_t"),
        (desc.DESC_CTRL, "desc_ctrl_t"),
        (desc.DESC_SYNC, "desc_sync_t"),
        (desc.DMA_BODY, "dma_body_t"),
        (desc.GEMM_BODY, "gemm_body_t"),
        (desc.QUANT_BODY, "quant_body_t"),
        (desc.VECTOR_BODY, "vector_body_t"),
        (desc.CQ_RECORD, "cq_record_t"),
    ],
)
def test_layout_matches_package(table, struct):
    fields = flatten_vector_params(struct_fields(package_source(), struct))
    assert [(n, w) for n, w in table] == fields


def test_body_widths():
    for fields in desc.BODIES.values():
        assert desc.width(fields) == desc.BODY_BITS
    assert desc.width(desc.CQ_RECORD) == 64
    desc_t = struct_fields(package_source(), "desc_t")
    assert desc_t == [("body", 384), ("sync", 64), ("ctrl", 64)]


def test_descriptor_round_trip():
    rng = random.Random(5)
    for opcode, fields in desc.BODIES.items():
        for _ in range(50):
            body = {name: rng.getrandbits(bits) for name, bits in fields}
            data = desc.encode(opcode, body, irq=True, waits=[(3, 7), (9, 0)], signals=[(15, 255)])
            decoded = desc.decode(data)
            assert decoded["opcode"] == opcode and decoded["irq"] == 1
            assert decoded["body"] == body
            assert decoded["refs"]["wait0"] == {"enable": 1, "reserved": 0, "sem": 3, "count": 7}
            assert decoded["refs"]["signal0"] == {"enable": 1, "reserved": 0, "sem": 15, "count": 255}
            assert decoded["refs"]["signal1"]["enable"] == 0


def test_known_bit_positions():
    data = desc.encode(desc.OP_GEMM, {"a_addr": 0x123456, "m": 0xBEEF, "fmt_a": 5, "bias_en": 1}, irq=True,
                       waits=[(2, 1)])
    word = int.from_bytes(data, "little")
    assert word & 0xF == 3 and (word >> 8) & 1 == 1
    assert (word >> 64) & 0xFFFF == 0x8201
    assert (word >> 128) & 0xFFFFFF == 0x123456
    assert (word >> (128 + 48)) & 0xFFFF == 0xBEEF
    assert (word >> (128 + 192 + 48)) & 0x7 == 5
    assert (word >> (128 + 192 + 55)) & 1 == 1
    dma = int.from_bytes(desc.encode(desc.OP_LOAD, {"dram_addr": (1 << 40) - 1, "pack": 2, "transpose": 1}), "little")
    assert (dma >> 128) & ((1 << 40) - 1) == (1 << 40) - 1
    assert (dma >> (128 + 48)) & 3 == 2 and (dma >> (128 + 50)) & 1 == 1
    assert desc.encode_record(0x1234, 8, 2, 0x89ABCDEF) == 0x89ABCDEF_02081234
