import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from sywrun import RTL, run  # noqa: E402


SOURCES = [
    RTL / "syw_ram_1r1w.v",
    RTL / "syw_csr_global.v",
    RTL / "syw_csr_port.v",
    RTL / "syw_csr_count.v",
    RTL / "syw_csr_ecc.v",
    RTL / "syw_csr.v",
    RTL / "checkers" / "syw_csr_check.sv",
    HERE / "syw_csr_bench.v",
]


def test_csr():
    run(
        "csr",
        "syw_csr_bench",
        SOURCES,
        "csr_bench",
        HERE,
        parameters={"N_LINKS": 24},
    )


def test_csr_four_links():
    run(
        "csr_n4",
        "syw_csr_bench",
        SOURCES,
        "csr_bench",
        HERE,
        parameters={"N_LINKS": 4},
        extra_env={"SYW_N_LINKS": "4"},
    )
