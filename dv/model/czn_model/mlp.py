"""Training step of a two-layer MLP as one job graph across the four rings."""

import math
import os

import numpy as np

from . import desc, fp32, vpu_asm
from .case import Case
from .formats import FMT_E4M3
from .jobs import (
    CQ_BASE_HI,
    CQ_BASE_LO,
    CQ_TAIL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_STATUS,
    RING_BASE_HI,
    RING_BASE_LO,
    RING_HEAD,
    RING_SIZE,
    RING_STATUS,
    RING_TAIL,
    ring_reg,
    sem_reg,
)
from .sparse import META_ADDR_ALIGN, META_STRIDE_UNIT

PROGRAM_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases", "vpu_programs")
PROGRAMS = ("layernorm", "gelu", "softmax_xent", "gelu_grad", "adam")

BATCH, INPUTS, HIDDEN, OUTPUTS = 32, 64, 64, 32
LN_EPSILON = 1e-5
GELU_SLOPE = 1.702
LEARNING_RATE = 1e-3
BETA1, BETA2 = 0.9, 0.999
ADAM_EPSILON = 1e-8
ADAM_STEP = 3

# Parameter block: the same layout holds the master weights, m, v and the gradients
W1_OFFSET = 0
B1_OFFSET = W1_OFFSET + 4 * HIDDEN * INPUTS
W2_OFFSET = B1_OFFSET + 4 * HIDDEN
B2_OFFSET = W2_OFFSET + 4 * OUTPUTS * HIDDEN
PARAM_BYTES = B2_OFFSET + 4 * OUTPUTS
PARAM_PITCH = 0x7000
VECTOR_BYTES = 128

SPM_SCALES = 0x100000
RING_AREA, RING_STEP = 0x10000, 0x8000
CQ_AREA, CQ_STEP = 0x50000, 0x2000
DATA_AREA = 0x100000

# Semaphores
SEM_UCODE, SEM_LN_INPUTS, SEM_WEIGHTS, SEM_TARGETS, SEM_ADAM_STATE = 0, 1, 2, 3, 4
SEM_TO_VECTOR, SEM_TO_MATRIX, SEM_TO_STORE = 5, 6, 7
SEMS = 8

RING_LOAD, RING_MATRIX, RING_VECTOR, RING_STORE = 0, 1, 2, 3


# Programs

def program_words(name):
    with open(os.path.join(PROGRAM_DIR, name + ".s")) as handle:
        return vpu_asm.assemble(handle.read())


def program_image():
    """All programs back to back: (instruction words, start entry of each program)."""
    words, starts = [], {}
    for name in PROGRAMS:
        starts[name] = len(words)
        words += program_words(name)
    return words, starts


def f32(value):
    return fp32.float_to_bits(float(value))


def adam_constants():
    """Bias-corrected step size and epsilon of the step, rounded to FP32."""
    correction = math.sqrt(1.0 - BETA2 ** ADAM_STEP)
    step = LEARNING_RATE * correction / (1.0 - BETA1 ** ADAM_STEP)
    return step, ADAM_EPSILON * correction


# Inputs and the float64 reference

def make_inputs(seed):
    """FP32 inputs of the step: data, targets, LayerNorm gain and shift, weights and Adam state."""
    gen = np.random.default_rng(seed)
    f = np.float32
    inputs = {
        "x": (gen.normal(0.0, 1.0, (BATCH, INPUTS)) * gen.uniform(0.5, 3.0, INPUTS) + gen.uniform(-2, 2, INPUTS)).astype(f),
        "gamma": gen.uniform(0.8, 1.2, INPUTS).astype(f),
        "beta": gen.uniform(-0.1, 0.1, INPUTS).astype(f),
        "labels": gen.integers(0, OUTPUTS, BATCH),
        "w1": (gen.normal(0.0, 1.0, (HIDDEN, INPUTS)) / math.sqrt(INPUTS)).astype(f),
        "b1": gen.uniform(-0.1, 0.1, HIDDEN).astype(f),
        "w2": (gen.normal(0.0, 1.0, (OUTPUTS, HIDDEN)) / math.sqrt(HIDDEN)).astype(f),
        "b2": gen.uniform(-0.1, 0.1, OUTPUTS).astype(f),
    }

    # Adam state after two earlier steps on other batches of the same data, with the gradients
    # taken at the present weights
    m = np.zeros(PARAM_BYTES // 4)
    v = np.zeros(PARAM_BYTES // 4)
    for _ in range(ADAM_STEP - 1):
        earlier = dict(inputs, x=(gen.normal(0.0, 1.0, (BATCH, INPUTS)) * inputs["x"].std(axis=0) + inputs["x"].mean(axis=0)),
                       labels=gen.integers(0, OUTPUTS, BATCH))
        grad = reference_step(dict(earlier, m=m, v=v))["grad"]
        m = BETA1 * m + (1.0 - BETA1) * grad
        v = BETA2 * v + (1.0 - BETA2) * grad * grad
    inputs["m"], inputs["v"] = m.astype(f), v.astype(f)
    return inputs


def targets(labels):
    onehot = np.zeros((BATCH, OUTPUTS), dtype=np.float32)
    onehot[np.arange(BATCH), labels] = 1.0
    return onehot


def param_block(w1, b1, w2, b2):
    return np.concatenate([np.ravel(w1), b1, np.ravel(w2), b2])


def split_block(block):
    """(w1, b1, w2, b2) of a flat parameter block."""
    ends = np.cumsum([HIDDEN * INPUTS, HIDDEN, OUTPUTS * HIDDEN, OUTPUTS])
    w1, b1, w2, b2, _ = np.split(np.asarray(block), ends)
    return w1.reshape(HIDDEN, INPUTS), b1, w2.reshape(OUTPUTS, HIDDEN), b2


def reference_step(inputs):
    """The same step in NumPy float64 without quantization."""
    d = {name: np.asarray(value, dtype=np.float64) for name, value in inputs.items() if name != "labels"}
    y = targets(inputs["labels"]).astype(np.float64)
    out = {}

    # Forward
    x = d["x"]
    mean = x.mean(axis=1, keepdims=True)
    var = ((x - mean) ** 2).mean(axis=1, keepdims=True)
    out["xn"] = (x - mean) / np.sqrt(var + LN_EPSILON) * d["gamma"] + d["beta"]
    out["z1"] = out["xn"] @ d["w1"].T + d["b1"]
    sigmoid = 1.0 / (1.0 + np.exp(-GELU_SLOPE * out["z1"]))
    out["h"] = out["z1"] * sigmoid
    out["dgelu"] = sigmoid + GELU_SLOPE * out["z1"] * sigmoid * (1.0 - sigmoid)
    out["z2"] = out["h"] @ d["w2"].T + d["b2"]
    shifted = np.exp(out["z2"] - out["z2"].max(axis=1, keepdims=True))
    out["p"] = shifted / shifted.sum(axis=1, keepdims=True)

    # Backward
    out["dz2"] = (out["p"] - y) / BATCH
    out["dh"] = out["dz2"] @ d["w2"]
    out["dz1"] = out["dh"] * out["dgelu"]
    grads = param_block(out["dz1"].T @ out["xn"], out["dz1"].sum(axis=0), out["dz2"].T @ out["h"], out["dz2"].sum(axis=0))
    out["grad"] = grads

    # Adam in its textbook form
    weights = param_block(d["w1"], d["b1"], d["w2"], d["b2"])
    m = BETA1 * d["m"] + (1.0 - BETA1) * grads
    v = BETA2 * d["v"] + (1.0 - BETA2) * grads * grads
    m_hat = m / (1.0 - BETA1 ** ADAM_STEP)
    v_hat = v / (1.0 - BETA2 ** ADAM_STEP)
    out["weights"] = weights - LEARNING_RATE * m_hat / (np.sqrt(v_hat) + ADAM_EPSILON)
    out["m"], out["v"] = m, v
    return out


# Job graph

class Arena:
    def __init__(self, base, limit):
        self.next, self.limit = base, limit

    def take(self, size, align):
        addr = -(-self.next // align) * align
        self.next = addr + size
        if self.next > self.limit:
            raise ValueError(f"arena overflow at {self.next:#x}")
        return addr


def dma(dram_addr, spm_addr, row_len, count1=1, dram_stride1=0, spm_stride1=0):
    return {"dram_addr": dram_addr, "spm_addr": spm_addr, "row_len": row_len, "count1": count1, "count2": 1,
            "count3": 1, "dram_stride1": dram_stride1, "spm_stride1": spm_stride1}


def f32_bytes(array):
    return np.ascontiguousarray(array, dtype="<f4").tobytes()


# Scratchpad buffers: FP32 matrices as (rows, row bytes), quantized ones as (rows, row bytes, scale
# rows, K blocks), where a scale table is K-block-major with one row of 32-byte words per block
FP32_BUFFERS = {
    "x": (BATCH, 4 * INPUTS), "ln": (2, 4 * INPUTS), "xn": (BATCH, 4 * INPUTS), "y": (BATCH, 4 * OUTPUTS),
    "z1": (BATCH, 4 * HIDDEN), "h": (BATCH, 4 * HIDDEN), "dgelu": (BATCH, 4 * HIDDEN), "z2": (BATCH, 4 * OUTPUTS),
    "p": (BATCH, 4 * OUTPUTS), "dz2": (BATCH, 4 * OUTPUTS), "dh": (BATCH, 4 * HIDDEN), "dz1": (BATCH, 4 * HIDDEN),
}
MX_BUFFERS = {
    "xq_row": (BATCH, INPUTS, BATCH, INPUTS // 32), "xq_col": (INPUTS, BATCH, INPUTS, 1),
    "w1q": (HIDDEN, INPUTS, HIDDEN, INPUTS // 32),
    "w2q_row": (OUTPUTS, HIDDEN, OUTPUTS, HIDDEN // 32), "w2q_col": (HIDDEN, OUTPUTS, HIDDEN, 1),
    "hq_row": (BATCH, HIDDEN, BATCH, HIDDEN // 32), "hq_col": (HIDDEN, BATCH, HIDDEN, 1),
    "dz2q_row": (BATCH, OUTPUTS, BATCH, OUTPUTS // 32), "dz2q_col": (OUTPUTS, BATCH, OUTPUTS, 1),
    "dz1q_col": (HIDDEN, BATCH, HIDDEN, 1),
}


# The sparse step prunes W1 2:4 along K. One QUANT writes it compressed for the forward GEMM and
# dense (pruned) along its other axis for the input gradient dx, and after Adam the next QUANT
# prunes the updated master again.
SPARSE_FP32_BUFFERS = dict(FP32_BUFFERS, dx=(BATCH, 4 * INPUTS))
SPARSE_MX_BUFFERS = dict(
    MX_BUFFERS,
    w1q=(HIDDEN, INPUTS // 2, HIDDEN, INPUTS // 32), w1q_col=(INPUTS, HIDDEN, INPUTS, HIDDEN // 32),
    dz1q_row=(BATCH, HIDDEN, BATCH, HIDDEN // 32),
    w1q_next=(HIDDEN, INPUTS // 2, HIDDEN, INPUTS // 32), w1q_next_col=(INPUTS, HIDDEN, INPUTS, HIDDEN // 32),
)
META_BUFFERS = ("w1_meta", "w1_meta_next")
META_UNIT = META_STRIDE_UNIT
W1_META_STRIDE = INPUTS // 32
META_BYTES = W1_META_STRIDE * META_UNIT * -(-HIDDEN // 32)


def scale_stride(rows):
    return -(-rows // 32) * 32


def plan_scratchpad(program_bytes, fp32_buffers=FP32_BUFFERS, mx_buffers=MX_BUFFERS, meta_buffers=()):
    """Addresses of every buffer. Elements (with any metadata) and scales of the MX buffers are
    each contiguous, so that one store moves each of them."""
    spm = Arena(0, 0x40000)
    place = {"ucode": spm.take(program_bytes, 32)}
    for name in ("param", "m", "v", "grad"):
        place[name] = spm.take(PARAM_PITCH, 128)
    for name, (rows, row_bytes) in fp32_buffers.items():
        place[name] = spm.take(rows * row_bytes, 128)
    place["mx_start"] = spm.next

    # Metadata goes first on its 256-byte grid, because a gap inside the stored range would hold
    # bytes that no job writes, and the model and the scratchpad need not agree on those.
    if meta_buffers:
        place["mx_start"] = -(-spm.next // META_ADDR_ALIGN) * META_ADDR_ALIGN
    for name in meta_buffers:
        place[name] = spm.take(META_BYTES, META_ADDR_ALIGN)
    for name, (rows, row_bytes, _, _) in mx_buffers.items():
        place[name] = spm.take(rows * row_bytes, 32)
    place["mx_end"] = spm.next
    scales = Arena(SPM_SCALES, SPM_SCALES + 0x2000)
    for name, (_, _, scale_rows, blocks) in mx_buffers.items():
        place[name + "_scales"] = scales.take(blocks * scale_stride(scale_rows), 32)
    place["scales_end"] = scales.next
    return place


def quant_body(place, source, rows, cols, row_out=None, col_out=None, mx_buffers=MX_BUFFERS):
    body = {"src_addr": place[source], "src_stride": FP32_BUFFERS.get(source, (0, 4 * cols))[1], "m": rows, "n": cols,
            "fmt": FMT_E4M3}
    if row_out:
        body.update(row_en=1, row_addr=place[row_out], row_stride=mx_buffers[row_out][1],
                    row_scale_addr=place[row_out + "_scales"], row_scale_stride=scale_stride(rows))
    if col_out:
        body.update(col_en=1, col_addr=place[col_out], col_stride=mx_buffers[col_out][1],
                    col_scale_addr=place[col_out + "_scales"], col_scale_stride=scale_stride(cols))
    return body


def gemm_body(place, a, b, k, out, out_stride, bias=None, mx_buffers=MX_BUFFERS):
    body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": mx_buffers[a][0], "n": mx_buffers[b][0], "k": k,
            "a_addr": place[a], "a_stride": mx_buffers[a][1],
            "a_scale_addr": place[a + "_scales"], "a_scale_stride": scale_stride(mx_buffers[a][2]),
            "b_addr": place[b], "b_stride": mx_buffers[b][1],
            "b_scale_addr": place[b + "_scales"], "b_scale_stride": scale_stride(mx_buffers[b][2]),
            "c_addr": out, "c_stride": out_stride}
    if bias is not None:
        body.update(bias_en=1, bias_addr=bias)
    return body


def vector_run(start, *params):
    body = {"load": 0, "pm_addr": start}
    body.update({f"param{i}": value & 0xFFFFFFFF for i, value in enumerate(params)})
    return body


class Rings:
    def __init__(self):
        self.queues = [[] for _ in range(4)]

    def add(self, ring, opcode, body=None, irq=False, waits=(), signals=()):
        self.queues[ring].append(desc.encode(opcode, body, irq=irq, waits=list(waits), signals=list(signals)))

    def size_log2(self, ring):
        return max(1, (len(self.queues[ring]) - 1).bit_length())


def pruned_w1(place, source, row_out, col_out, meta):
    """QUANT of W1 from the parameter block, pruned 2:4 along K, rows and columns in one pass."""
    body = quant_body(place, source, HIDDEN, INPUTS, row_out=row_out, col_out=col_out, mx_buffers=SPARSE_MX_BUFFERS)
    body.update(prune=1, meta_addr=place[meta], meta_stride=W1_META_STRIDE)
    return body


def build(name, build_name, seed, latency=20, backpressure=0, sparse=False):
    """(case, DRAM addresses of the stored results, inputs, scratchpad addresses) of one training step,
    with W1 2:4 sparse when asked."""
    case = Case(name, build=build_name, latency=latency, backpressure=backpressure, timeout=1_500_000)
    inputs = make_inputs(seed)
    words, starts = program_image()
    words = words + [0] * (-len(words) % 4)
    if sparse:
        mx = SPARSE_MX_BUFFERS
        place = plan_scratchpad(8 * len(words), SPARSE_FP32_BUFFERS, mx, META_BUFFERS)
    else:
        mx = MX_BUFFERS
        place = plan_scratchpad(8 * len(words))
    p = place
    dram = Arena(DATA_AREA, 0x400000)
    rings = Rings()

    # DRAM inputs and their loads, each signalling the semaphore its consumer waits on
    loads = [
        ("ucode", vpu_asm.to_bytes(words), SEM_UCODE),
        ("x", f32_bytes(inputs["x"]), SEM_LN_INPUTS),
        ("ln", f32_bytes(np.concatenate([inputs["gamma"], inputs["beta"]])), SEM_LN_INPUTS),
        ("param", f32_bytes(param_block(inputs["w1"], inputs["b1"], inputs["w2"], inputs["b2"])), SEM_WEIGHTS),
        ("y", f32_bytes(targets(inputs["labels"])), SEM_TARGETS),
    ]
    for buffer, payload, sem in loads:
        addr = dram.take(len(payload), 64)
        case.load(addr, payload)
        rings.add(RING_LOAD, desc.OP_LOAD, dma(addr, p[buffer], len(payload)), signals=[(sem, 1)])

    # m and v sit PARAM_PITCH apart in both memories, so one two-row load brings them in
    state = dram.take(2 * PARAM_PITCH, 64)
    case.load(state, f32_bytes(inputs["m"]))
    case.load(state + PARAM_PITCH, f32_bytes(inputs["v"]))
    rings.add(RING_LOAD, desc.OP_LOAD, dma(state, p["m"], PARAM_BYTES, 2, PARAM_PITCH, PARAM_PITCH),
              signals=[(SEM_ADAM_STATE, 1)])

    # Vector ring. Each job that feeds the matrix ring passes a token on SEM_TO_MATRIX, and each job
    # with results to store one on SEM_TO_STORE. The producers of one semaphore are ordered by
    # the data dependences, so the k-th token always comes from the k-th producer.
    neg_step, epsilon = adam_constants()
    to_matrix_and_store = [(SEM_TO_MATRIX, 1), (SEM_TO_STORE, 1)]
    rings.add(RING_VECTOR, desc.OP_VECTOR, {"load": 1, "pm_addr": 0, "count": len(words), "ucode_addr": p["ucode"]},
              waits=[(SEM_UCODE, 1)])
    rings.add(RING_VECTOR, desc.OP_VECTOR,
              vector_run(starts["layernorm"], p["x"], p["xn"], INPUTS, BATCH, p["ln"], p["ln"] + 4 * INPUTS,
                         f32(1.0 / INPUTS), f32(LN_EPSILON)),
              waits=[(SEM_LN_INPUTS, 2)], signals=to_matrix_and_store)
    rings.add(RING_VECTOR, desc.OP_VECTOR,
              vector_run(starts["gelu"], p["z1"], p["h"], p["dgelu"], BATCH * HIDDEN // 32),
              waits=[(SEM_TO_VECTOR, 1)], signals=to_matrix_and_store)
    rings.add(RING_VECTOR, desc.OP_VECTOR,
              vector_run(starts["softmax_xent"], p["z2"], p["p"], OUTPUTS, BATCH, p["y"], p["dz2"], f32(1.0 / BATCH),
                         p["grad"] + B2_OFFSET),
              waits=[(SEM_TO_VECTOR, 1), (SEM_TARGETS, 1)], signals=to_matrix_and_store)
    rings.add(RING_VECTOR, desc.OP_VECTOR,
              vector_run(starts["gelu_grad"], p["dh"], p["dgelu"], p["dz1"], BATCH, HIDDEN, p["grad"] + B1_OFFSET),
              waits=[(SEM_TO_VECTOR, 1)], signals=to_matrix_and_store)
    # In the sparse step Adam also waits for the dx GEMM, and hands the new master to the next QUANT
    rings.add(RING_VECTOR, desc.OP_VECTOR,
              vector_run(starts["adam"], p["param"], p["grad"], PARAM_BYTES // VECTOR_BYTES, PARAM_PITCH,
                         f32(-neg_step), f32(epsilon), f32(BETA1), f32(BETA2)),
              waits=[(SEM_TO_VECTOR, 3 if sparse else 2), (SEM_ADAM_STATE, 1)],
              signals=to_matrix_and_store if sparse else [(SEM_TO_STORE, 1)])

    # Matrix ring: quantizer and GEMM jobs. A FENCE ahead of each GEMM waits for the quantizer
    # jobs before it, and keeps the GEMM tokens to the vector ring in ring order.
    to_vector = [(SEM_TO_VECTOR, 1)]
    to_vector_and_store = [(SEM_TO_VECTOR, 1), (SEM_TO_STORE, 1)]
    token = [(SEM_TO_MATRIX, 1)]
    ring = RING_MATRIX
    if sparse:
        rings.add(ring, desc.OP_QUANT, pruned_w1(p, "param", "w1q", "w1q_col", "w1_meta"), waits=[(SEM_WEIGHTS, 1)])
    else:
        rings.add(ring, desc.OP_QUANT, quant_body(p, "param", HIDDEN, INPUTS, row_out="w1q"), waits=[(SEM_WEIGHTS, 1)])
    w2 = dict(quant_body(p, "param", OUTPUTS, HIDDEN, row_out="w2q_row", col_out="w2q_col"),
              src_addr=p["param"] + W2_OFFSET)
    rings.add(ring, desc.OP_QUANT, w2)
    rings.add(ring, desc.OP_QUANT, quant_body(p, "xn", BATCH, INPUTS, row_out="xq_row", col_out="xq_col"), waits=token)
    rings.add(ring, desc.OP_FENCE)
    forward = gemm_body(p, "xq_row", "w1q", INPUTS, p["z1"], 4 * HIDDEN, p["param"] + B1_OFFSET, mx_buffers=mx)
    if sparse:
        forward.update(sparse=1, meta_addr=p["w1_meta"], meta_stride=W1_META_STRIDE)
    rings.add(ring, desc.OP_GEMM, forward, signals=to_vector_and_store)
    rings.add(ring, desc.OP_QUANT, quant_body(p, "h", BATCH, HIDDEN, row_out="hq_row", col_out="hq_col"), waits=token)
    rings.add(ring, desc.OP_FENCE)
    rings.add(ring, desc.OP_GEMM, gemm_body(p, "hq_row", "w2q_row", HIDDEN, p["z2"], 4 * OUTPUTS, p["param"] + B2_OFFSET),
              signals=to_vector_and_store)
    rings.add(ring, desc.OP_QUANT, quant_body(p, "dz2", BATCH, OUTPUTS, row_out="dz2q_row", col_out="dz2q_col"),
              waits=token)
    rings.add(ring, desc.OP_FENCE)
    rings.add(ring, desc.OP_GEMM, gemm_body(p, "dz2q_row", "w2q_col", OUTPUTS, p["dh"], 4 * HIDDEN),
              signals=to_vector_and_store)
    rings.add(ring, desc.OP_FENCE)
    rings.add(ring, desc.OP_GEMM, gemm_body(p, "dz2q_col", "hq_col", BATCH, p["grad"] + W2_OFFSET, 4 * HIDDEN),
              signals=to_vector)
    rings.add(ring, desc.OP_QUANT, quant_body(p, "dz1", BATCH, HIDDEN, row_out="dz1q_row" if sparse else None,
                                              col_out="dz1q_col", mx_buffers=mx), waits=token)
    rings.add(ring, desc.OP_FENCE)
    rings.add(ring, desc.OP_GEMM, gemm_body(p, "dz1q_col", "xq_col", BATCH, p["grad"] + W1_OFFSET, 4 * INPUTS),
              signals=to_vector)
    if sparse:
        rings.add(ring, desc.OP_GEMM, gemm_body(p, "dz1q_row", "w1q_col", HIDDEN, p["dx"], 4 * INPUTS, mx_buffers=mx),
                  signals=to_vector)
        rings.add(ring, desc.OP_QUANT, pruned_w1(p, "param", "w1q_next", "w1q_next_col", "w1_meta_next"),
                  waits=token, signals=[(SEM_TO_STORE, 1)])

    # Store ring, in the order of the SEM_TO_STORE tokens: layer norm, GEMM 1, GELU, GEMM 2,
    # softmax, GEMM 3, GELU gradient, Adam
    results = {}

    def store(buffer, length, wait=True, spm_addr=None):
        addr = dram.take(length, 64)
        results[buffer] = addr
        rings.add(RING_STORE, desc.OP_STORE, dma(addr, p[buffer] if spm_addr is None else spm_addr, length),
                  waits=[(SEM_TO_STORE, 1)] if wait else [])

    def fp32_size(buffer):
        rows, row_bytes = SPARSE_FP32_BUFFERS[buffer]
        return rows * row_bytes

    for group in (["xn"], ["z1"], ["h", "dgelu"], ["z2"], ["p", "dz2"], ["dh"], ["dz1"]):
        for index, buffer in enumerate(group):
            store(buffer, fp32_size(buffer), wait=index == 0)
    store("param", PARAM_BYTES)
    for buffer in ("m", "v", "grad"):
        store(buffer, PARAM_BYTES, wait=False)
    if sparse:
        store("dx", fp32_size("dx"), wait=False)

    # The MX stores of the sparse step wait for the last QUANT, which prunes the new master
    store("mx", p["mx_end"] - p["mx_start"], wait=sparse, spm_addr=p["mx_start"])
    store("scales", p["scales_end"] - SPM_SCALES, wait=False, spm_addr=SPM_SCALES)
    rings.add(RING_STORE, desc.OP_FENCE, irq=True)

    # Host: consumers first, so that every ring has work queued before the loads start
    for ring in (RING_STORE, RING_VECTOR, RING_MATRIX, RING_LOAD):
        base = RING_AREA + RING_STEP * ring
        for index, data in enumerate(rings.queues[ring]):
            case.load(base + 64 * index, data)
    case.write(REG_IRQ_ENABLE, 0xFF)
    for ring in range(4):
        base, cq_base = RING_AREA + RING_STEP * ring, CQ_AREA + CQ_STEP * ring
        case.write(ring_reg(ring, RING_BASE_LO), base)
        case.write(ring_reg(ring, RING_BASE_HI), 0)
        case.write(ring_reg(ring, RING_SIZE), rings.size_log2(ring))
        case.write(ring_reg(ring, CQ_BASE_LO), cq_base)
        case.write(ring_reg(ring, CQ_BASE_HI), 0)
    for ring in (RING_STORE, RING_VECTOR, RING_MATRIX, RING_LOAD):
        case.write(ring_reg(ring, RING_TAIL), len(rings.queues[ring]))
    case.irq("done")
    case.wait_idle()
    for ring in range(4):
        case.read(ring_reg(ring, RING_HEAD))
        case.read(ring_reg(ring, CQ_TAIL))
        case.read(ring_reg(ring, RING_STATUS))
    case.read(REG_STATUS)
    for sem in range(SEMS):
        case.read(sem_reg(sem))
    case.read(REG_IRQ_STATUS)
    case.write(REG_IRQ_STATUS, 0xFF)
    case.read(REG_IRQ_STATUS)
    return case, results, inputs, place


CASES = (("mlp_step", "small"), ("mlp_step_large", "large"))
SPARSE_CASES = (("mlp_sparse_step", "small"), ("mlp_sparse_step_large", "large"))
CASE_SETTINGS = {"small": {"latency": 20, "backpressure": 10}, "large": {"latency": 80, "backpressure": 0}}


def training_case(name, build_name, rng):
    """Builder for the case generator."""
    case, _, _, _ = build(name, build_name, rng.getrandbits(32), **CASE_SETTINGS[build_name])
    return case, {}


def sparse_training_case(name, build_name, rng):
    """Builder for the case generator, the step with W1 2:4 sparse."""
    case, _, _, _ = build(name, build_name, rng.getrandbits(32), sparse=True, **CASE_SETTINGS[build_name])
    return case, {}


# Reading results back

def read_f32(image, addr, count):
    raw = bytes(image[addr + i] for i in range(4 * count))
    return np.frombuffer(raw, dtype="<f4").astype(np.float64)


def results_of(image, results):
    """Float64 arrays of the stored FP32 results."""
    out = {}
    for buffer, (rows, row_bytes) in SPARSE_FP32_BUFFERS.items():
        if buffer in results:
            out[buffer] = read_f32(image, results[buffer], rows * row_bytes // 4).reshape(rows, row_bytes // 4)
    for buffer in ("param", "m", "v", "grad"):
        out[buffer] = read_f32(image, results[buffer], PARAM_BYTES // 4)
    return out


class VectorMemo:
    """Replays a vector program run that an earlier event order already made from the same state.

    The case generator plays every case under many event orders, and the Python vector unit
    dominates the run time of the training step. A replay needs the same body, program memory and
    vector registers, and the same value at every scratchpad byte the run read.
    """

    def __init__(self, run):
        self.run = run
        self.seen = {}

    @staticmethod
    def _state(unit, body):
        return (tuple(sorted(body.items())), tuple(unit.program), tuple(tuple(r) for r in unit.vregs),
                tuple(unit.vdefined))

    def __call__(self, unit, spm, body):
        if body["load"]:
            return self.run(unit, spm, body)
        key = self._state(unit, body)
        for reads, writes, result, registers in self.seen.get(key, []):
            if all(spm.read_byte(addr) == value for addr, value in reads.items()) and not spm.is_undefined(reads):
                for addr, value in writes.items():
                    spm.write_byte(addr, value)
                unit.vregs = [list(r) for r in registers[0]]
                unit.vdefined = list(registers[1])
                unit.sregs = list(registers[2])
                return result

        before = (bytes(spm.elem), bytes(spm.scale))
        undefined_before = set(spm.undefined)
        result = self.run(unit, spm, body)
        status, reads, writes = result
        if not spm.is_undefined(reads) and not spm.undefined - undefined_before:
            store = {}
            for addr in reads:
                memory, offset, _ = spm.locate(addr)
                store[addr] = (before[0] if memory is spm.elem else before[1])[offset]
            registers = ([list(r) for r in unit.vregs], list(unit.vdefined), list(unit.sregs))
            entry = (store, {addr: spm.read_byte(addr) for addr in writes}, (status, set(reads), set(writes)), registers)
            self.seen.setdefault(key, []).append(entry)
        return result
