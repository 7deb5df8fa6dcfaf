from pathlib import Path

import pytest

import sywrun

HERE = Path(__file__).resolve().parent

N_LINKS = 4

DIRECTIONS = ["backbone_to_slave", "backbone_to_master", "slave_to_backbone",
              "master_to_backbone", "slave_to_master", "master_to_slave"]


def run_modes(testcase):
    sywrun.run_top("backbone_modes", HERE, N_LINKS, testcase=testcase)


@pytest.mark.parametrize("direction", DIRECTIONS)
def test_mode_change(direction):
    run_modes(f"test_{direction}")


@pytest.mark.parametrize("direction", DIRECTIONS)
def test_mode_change_guarded(direction):
    run_modes(f"test_guarded_{direction}")


def test_reset_mid_sync_frame():
    run_modes("test_reset_mid_sync_frame")
