import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
for path in (DV, DV / "model", DV / "tb"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sywrun  # noqa: E402

N_LINKS = 4


def run_backbone(testcase, seed=1):
    sywrun.run_top("backbone_timing", HERE, N_LINKS, seed=seed, testcase=testcase)


def test_backbone_slot_timing():
    run_backbone("test_backbone_slot_timing")


def test_sync_between_tunnel_frames():
    run_backbone("test_sync_between_tunnel_frames")
