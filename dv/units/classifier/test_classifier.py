import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402

SOURCES = [
    RTL / "syw_rr_arb.v",
    RTL / "syw_classifier.v",
    RTL / "checkers" / "syw_classifier_check.sv",
]


@pytest.mark.parametrize("links", [24, 7])
def test_classifier(links):
    run(
        f"classifier{links}",
        "syw_classifier",
        SOURCES,
        "classifier_bench",
        HERE,
        parameters={"N_LINKS": links},
        extra_env={"SYW_N_LINKS": str(links)},
    )
