# Committed cases are exactly what the generator writes today
import filecmp
import os
import subprocess
import sys

import pytest

MODEL_DIR = os.path.join(os.path.dirname(__file__), "..")
REPO = os.path.join(MODEL_DIR, "..", "..")
GENERATOR = os.path.join(MODEL_DIR, "gen_cases.py")
COMMITTED = os.path.join(REPO, "dv", "tests", "cases")
LISTS = {"top/cases": "small", "top_large/cases": "large", "top_large/cases_release": "large", "top/cases_perf": "large"}

sys.path.insert(0, MODEL_DIR)
import gen_cases  # noqa: E402

NAMES = [name for name, _ in gen_cases.builders(gen_cases.PERF_DEFAULT)]
PERF_NAME = gen_cases.util_name(gen_cases.PERF_DEFAULT)
FULL_PERF_NAME = gen_cases.util_name((512, 512, 512))


def listed(list_names):
    names = set()
    for list_name in list_names:
        with open(os.path.join(REPO, "dv", list_name)) as handle:
            names.update(line.split()[0] for line in handle if line.strip() and not line.startswith("#"))
    return names


# Cases that only the release lists name are regenerated with make test-release
RELEASE_LISTS = [name for name in LISTS if name.endswith("cases_release")]
RELEASE_NAMES = sorted(listed(RELEASE_LISTS) - listed(set(LISTS) - set(RELEASE_LISTS)))
QUICK_NAMES = [name for name in NAMES if name != PERF_NAME and name not in RELEASE_NAMES]

# The utilization case takes the job model minutes, so it is regenerated only on request
PERF_REASON = "set CZN_PERF_CASES=1 to regenerate the utilization case (several minutes)"
RELEASE_REASON = "set CZN_RELEASE_CASES=1 to regenerate the cases of the release lists (make test-release)"


def generate(tmp_path_factory, names):
    out = tmp_path_factory.mktemp("cases")
    subprocess.run([sys.executable, GENERATOR, "--out", str(out), "--only"] + names, check=True, capture_output=True)
    return out


@pytest.fixture(scope="module")
def generated(tmp_path_factory):
    return generate(tmp_path_factory, QUICK_NAMES)


def compare(generated, name):
    fresh, kept = os.path.join(generated, name), os.path.join(COMMITTED, name)
    assert os.path.isdir(kept), f"{name} is not committed"
    assert sorted(os.listdir(fresh)) == sorted(os.listdir(kept))
    for file_name in os.listdir(fresh):
        assert filecmp.cmp(os.path.join(fresh, file_name), os.path.join(kept, file_name), shallow=False), file_name


@pytest.mark.parametrize("name", QUICK_NAMES)
def test_case_matches_committed(generated, name):
    compare(generated, name)


@pytest.mark.skipif(not os.environ.get("CZN_PERF_CASES"), reason=PERF_REASON)
def test_perf_case_matches_committed(tmp_path_factory):
    compare(generate(tmp_path_factory, [PERF_NAME]), PERF_NAME)


@pytest.mark.skipif(not os.environ.get("CZN_RELEASE_CASES"), reason=RELEASE_REASON)
def test_release_cases_match_committed(tmp_path_factory):
    assert RELEASE_NAMES
    generated = generate(tmp_path_factory, RELEASE_NAMES)
    for name in RELEASE_NAMES:
        compare(generated, name)


def test_no_stale_generated_case():
    stale = []
    for name in os.listdir(COMMITTED):
        meta = os.path.join(COMMITTED, name, "meta.txt")
        if os.path.isfile(meta):
            with open(meta) as handle:
                if handle.readline().startswith(gen_cases.HEADER) and name not in NAMES + [FULL_PERF_NAME]:
                    stale.append(name)
    assert not stale


@pytest.mark.parametrize("list_name", sorted(LISTS))
def test_listed_cases_exist_for_their_build(list_name):
    with open(os.path.join(REPO, "dv", list_name)) as handle:
        lines = [line.split() for line in handle if line.strip() and not line.startswith("#")]
    assert lines
    for words in lines:
        assert len(words) in (1, 2) and words[1:] in ([], ["reset_test"]), words
        with open(os.path.join(COMMITTED, words[0], "meta.txt")) as meta:
            assert f"build {LISTS[list_name]}\n" in meta.read().splitlines(keepends=True), words[0]
