import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parents[1], HERE.parents[1] / "model"):
    sys.path.insert(0, str(path))

from sywrun import RTL, run  # noqa: E402

SOURCES = [
    RTL / "syw_lnode_tx.v",
    RTL / "syw_lnode_rx.v",
    RTL / "syw_lnode.v",
    RTL / "checkers" / "syw_lnode_check.sv",
    HERE / "syw_lnode_tb.v",
]


def test_lnode():
    run(
        name="lnode",
        toplevel="syw_lnode_tb",
        sources=SOURCES,
        test_module="lnode_cases",
        test_dir=HERE,
    )
