# Training step with W1 2:4 sparse, against float64 with the pruned weights
import numpy as np
import pytest

from czn_model import mlp, quant
from czn_model.case import play
from czn_model.formats import FMT_E4M3
from czn_model.jobs import STATUS_OK

SEED = 11
# A product of two E4M3 elements is off by at most about 2^-3, and the norm of a whole result far
# less. Dropping half of W1 moves z1 and dx by about a third, so the dense weights must miss.
TOLERANCE = 2.0 ** -3
DENSE_MISS = 2.0 ** -2


@pytest.fixture(scope="module")
def step():
    case, results, inputs, place = mlp.build("mlp_sparse_step", "small", SEED, sparse=True)
    outcome = play(case, None)
    return outcome, mlp.results_of(outcome.image, results), results, inputs, place


def pruned(weights):
    """Two largest magnitudes of every group of four along a row, the lower position on a tie."""
    groups = np.asarray(weights, dtype=np.float32).reshape(-1, 4)
    order = np.argsort(-np.abs(groups), axis=1, kind="stable")
    keep = np.zeros(groups.shape, dtype=bool)
    np.put_along_axis(keep, order[:, :2], True, axis=1)
    return np.where(keep, groups, np.float32(0)).reshape(np.shape(weights))


def relative(got, want):
    return np.linalg.norm(np.asarray(got) - want) / np.linalg.norm(want)


def stored_bytes(outcome, results, place, buffer, length):
    base = results["mx"] + place[buffer] - place["mx_start"]
    return [outcome.image[base + i] for i in range(length)]


def dense_codes(outcome, results, place, buffer, meta):
    """Compressed E4M3 rows of W1 and their metadata words from the stored image, made dense."""
    rows = []
    kept = stored_bytes(outcome, results, place, buffer, mlp.HIDDEN * mlp.INPUTS // 2)
    words = stored_bytes(outcome, results, place, meta, mlp.W1_META_STRIDE * mlp.META_UNIT * mlp.HIDDEN // 32)
    for n in range(mlp.HIDDEN):
        row = [0] * mlp.INPUTS
        for block in range(mlp.INPUTS // 32):
            offset = (n // 32) * mlp.W1_META_STRIDE * mlp.META_UNIT + 128 * block + 4 * (n % 32)
            word = int.from_bytes(bytes(words[offset:offset + 4]), "little")
            for e in range(16):
                position = 32 * block + 4 * (e // 2) + ((word >> (2 * e)) & 3)
                row[position] = kept[n * mlp.INPUTS // 2 + 16 * block + e]
        rows.append(row)
    return rows


def test_metadata_fields_are_legal(step):
    _, _, _, _, place = step
    for buffer in mlp.META_BUFFERS:
        assert place[buffer] % 256 == 0
        assert place[buffer] < 0x100000
    assert mlp.W1_META_STRIDE % 2 == 0
    assert mlp.W1_META_STRIDE >= -(-mlp.INPUTS // 32)


def test_stored_range_has_no_gap(step):
    _, _, _, _, place = step
    sizes = [rows * row_bytes for rows, row_bytes, _, _ in mlp.SPARSE_MX_BUFFERS.values()]
    assert place["mx_end"] - place["mx_start"] == sum(sizes) + len(mlp.META_BUFFERS) * mlp.META_BYTES


def test_every_job_completes(step):
    outcome = step[0]
    assert len(outcome.records) > 30
    assert all(status == STATUS_OK for _, _, status, _, _ in outcome.records)
    assert outcome.sems == [0] * 16


def test_forward_uses_the_pruned_weights(step):
    _, got, _, inputs, _ = step
    want = got["xn"] @ pruned(inputs["w1"]).astype(np.float64).T + inputs["b1"]
    assert relative(got["z1"], want) <= TOLERANCE
    dense = got["xn"] @ inputs["w1"].astype(np.float64).T + inputs["b1"]
    assert relative(got["z1"], dense) > DENSE_MISS


def test_input_gradient_through_the_pruned_transpose(step):
    _, got, _, inputs, _ = step
    want = got["dz1"] @ pruned(inputs["w1"]).astype(np.float64)
    assert np.all(np.isfinite(got["dx"]))
    assert relative(got["dx"], want) <= TOLERANCE
    assert relative(got["dx"], got["dz1"] @ inputs["w1"].astype(np.float64)) > DENSE_MISS


def test_compressed_w1_is_the_pruned_row_quantization(step):
    outcome, _, results, inputs, place = step
    _, codes = quant.quantize(pruned(inputs["w1"]).view(np.uint32).tolist(), FMT_E4M3, "row")
    assert dense_codes(outcome, results, place, "w1q", "w1_meta") == codes


def test_next_quant_prunes_the_updated_master(step):
    outcome, got, results, _, place = step
    w1 = mlp.split_block(got["param"])[0].astype(np.float32)
    _, codes = quant.quantize(pruned(w1).view(np.uint32).tolist(), FMT_E4M3, "row")
    assert dense_codes(outcome, results, place, "w1q_next", "w1_meta_next") == codes
    _, col_codes = quant.quantize(pruned(w1).view(np.uint32).tolist(), FMT_E4M3, "col")
    stored = stored_bytes(outcome, results, place, "w1q_next_col", mlp.INPUTS * mlp.HIDDEN)
    assert [stored[n * mlp.HIDDEN:(n + 1) * mlp.HIDDEN] for n in range(mlp.INPUTS)] == col_codes
