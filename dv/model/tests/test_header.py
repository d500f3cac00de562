# The software header agrees with the shared package's descriptors and the model's register map
import os
import re

from czn_model import desc, jobs
from test_desc import flatten_vector_params, localparams, package_source, struct_fields

HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "include", "czn_regs.h")


def header_text():
    with open(HEADER) as handle:
        return handle.read()


def field_positions(layout, first_bit):
    """Bit offset and width of every field of a most-significant-first layout."""
    positions = {}
    bit = first_bit + sum(width for _, width in layout)
    for name, width in layout:
        bit -= width
        positions[name] = (bit, width)
    return positions


def header_fields(prefix):
    found = {}
    pattern = r"#define CZN_" + prefix + r"_(\w+)\s+CZN_FIELD\((\d+), (\d+), (\d+)\)"
    for name, word, lsb, bits in re.findall(pattern, header_text()):
        found[name.lower()] = (64 * int(word) + int(lsb), int(bits))
    return found


def named_fields(layout, first_bit):
    return {name: place for name, place in field_positions(layout, first_bit).items()
            if not name.startswith(("reserved", "param"))}


def check_layout(prefix, layout, struct, first_bit=128):
    found = header_fields(prefix)
    package = flatten_vector_params(struct_fields(package_source(), struct))
    assert found == named_fields(package, first_bit)

    # The model may lag the package by new fields, but the fields it has must agree
    model = named_fields(layout, first_bit)
    assert {name: found.get(name) for name in model} == model


def test_dma_body():
    check_layout("DMA", desc.DMA_BODY, "dma_body_t")


def test_gemm_body():
    check_layout("GEMM", desc.GEMM_BODY, "gemm_body_t")


def test_quant_body():
    check_layout("QUANT", desc.QUANT_BODY, "quant_body_t")


def test_vector_body():
    check_layout("VECTOR", desc.VECTOR_BODY, "vector_body_t")


def test_meta_stride_unit():
    match = re.search(r"#define CZN_META_STRIDE_UNIT\s+(\d+)u", header_text())
    assert match and int(match.group(1)) == localparams(package_source())["META_STRIDE_UNIT"]


def test_common_words():
    control = field_positions(desc.DESC_CTRL, 0)
    sync = field_positions(desc.DESC_SYNC, 64)
    found = header_fields("DESC")
    assert found["opcode"] == control["opcode"]
    assert found["irq"] == control["irq"]
    for name in ("wait0", "wait1", "signal0", "signal1"):
        assert found[name] == sync[name]


def test_registers():
    text = header_text()
    names = {
        "ID": jobs.REG_ID, "VERSION": jobs.REG_VERSION, "BUILD": jobs.REG_BUILD,
        "STATUS": jobs.REG_STATUS, "IRQ_STATUS": jobs.REG_IRQ_STATUS,
        "IRQ_ENABLE": jobs.REG_IRQ_ENABLE, "PERF_CYCLES_LO": jobs.REG_PERF_CYCLES_LO,
        "PERF_CTRL": jobs.REG_PERF_CTRL, "PWR_STATUS": jobs.REG_PWR_STATUS,
    }
    for name, value in names.items():
        match = re.search(r"#define CZN_REG_" + name + r"\s+0x([0-9A-F]+)u", text)
        assert match and int(match.group(1), 16) == value, name
    ring = {
        "BASE_LO": jobs.RING_BASE_LO, "SIZE": jobs.RING_SIZE, "HEAD": jobs.RING_HEAD,
        "TAIL": jobs.RING_TAIL, "CQ_BASE_LO": jobs.CQ_BASE_LO, "CQ_HEAD": jobs.CQ_HEAD,
        "CQ_TAIL": jobs.CQ_TAIL, "CTRL": jobs.RING_CTRL, "STATUS": jobs.RING_STATUS,
        "ERROR": jobs.RING_ERROR,
    }
    for name, value in ring.items():
        match = re.search(r"#define CZN_RING_" + name + r"\s+0x([0-9A-F]+)u", text)
        assert match and int(match.group(1), 16) == value, name


def test_status_codes():
    text = header_text()
    for name in ("OK", "INVALID", "SLVERR", "DECERR", "FETCH_SLVERR", "FETCH_DECERR",
                 "SEM_OVERFLOW", "VPU_FAULT", "ABORTED", "CQ_SLVERR", "CQ_DECERR"):
        match = re.search(r"CZN_STATUS_" + name + r" = 0x([0-9A-F]+)", text)
        assert match and int(match.group(1), 16) == getattr(jobs, "STATUS_" + name), name
