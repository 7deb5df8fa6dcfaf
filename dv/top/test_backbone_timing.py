from pathlib import Path

import sywrun

HERE = Path(__file__).resolve().parent

N_LINKS = 4


def run_backbone(testcase, seed=1):
    sywrun.run_top("backbone_timing", HERE, N_LINKS, seed=seed, testcase=testcase)


def test_backbone_slot_timing():
    run_backbone("test_backbone_slot_timing")


def test_sync_between_tunnel_frames():
    run_backbone("test_sync_between_tunnel_frames")
