import os

import pytest

from test_full import run_full

# soak seeds start at 101, clear of the CI seeds
SEEDS = int(os.environ.get("SYW_SOAK_SEEDS", "20"))


@pytest.mark.parametrize("seed", range(101, 101 + SEEDS))
def test_full_random_soak(seed):
    run_full(seed)
