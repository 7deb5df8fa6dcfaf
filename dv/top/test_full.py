from pathlib import Path

import pytest

import sywrun

HERE = Path(__file__).resolve().parent


def run_full(seed):
    sywrun.run_top("top_full", HERE, 24, seed=seed)


@pytest.mark.full_size
def test_full_random_seed1():
    run_full(1)


@pytest.mark.full_size
def test_full_random_seed2():
    run_full(2)


# scrubber on and single errors planted in the tables during the traffic
@pytest.mark.full_size
def test_full_random_scrub_seed3(monkeypatch):
    monkeypatch.setenv("SYW_FULL_SCRUB", "4")
    run_full(3)


# six link ports in per-protocol mode, with random class masks in every row
@pytest.mark.full_size
def test_full_random_per_protocol_seed4(monkeypatch):
    monkeypatch.setenv("SYW_FULL_PER_PROTOCOL", "6")
    run_full(4)
