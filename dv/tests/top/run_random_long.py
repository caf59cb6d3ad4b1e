"""Long constrained-random seeds of bx_top at 4 links"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (HERE.parents[1] / "common", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import test_top_random  # noqa: E402
import top_random_tests  # noqa: E402


def left_out(kind):
    """The seeds of one kind that make test does not run. Their known issues are listed in test_top_random.py."""
    return test_top_random.seed_params(seed for seed in test_top_random.kind_seeds(kind)
                                       if seed not in test_top_random.CHANGE_SEEDS[kind])


@pytest.mark.parametrize("seed", left_out("wide"))
def test_random_wide(seed):
    test_top_random.check_seed(seed)


@pytest.mark.parametrize("seed", left_out("dense"))
def test_random_dense(seed):
    test_top_random.check_seed(seed)


@pytest.mark.parametrize("seed", left_out("edge"))
def test_random_edge(seed):
    test_top_random.check_seed(seed)


@pytest.mark.parametrize("seed", left_out("host"))
def test_random_host(seed):
    test_top_random.check_seed(seed)


@pytest.mark.parametrize("seed", left_out("idle"))
def test_random_idle(seed):
    test_top_random.check_seed(seed)


@pytest.mark.parametrize("seed", test_top_random.seed_params(top_random_tests.LONG_SEEDS))
def test_random_long(seed):
    test_top_random.check_seed(seed)
