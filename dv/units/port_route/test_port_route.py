import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE.parents[1] / "model"):
    sys.path.insert(0, str(path))

from sywrun import RTL, run  # noqa: E402

CHECKERS = [RTL / "checkers" / name for name in ("syw_fifo_check.sv", "syw_port_in_check.sv", "syw_route_check.sv")]
PRIMITIVES = [
    RTL / name for name in ("syw_fifo.v", "syw_rr_arb.v", "syw_ram_1rw.v", "syw_ram_1r1w.v", "syw_ecc_enc.v", "syw_ecc_dec.v")
]


def run_port(test_module):
    run(
        name="port_route_port",
        toplevel="syw_port_route_tb",
        sources=PRIMITIVES + [RTL / "syw_port_in.v", RTL / "syw_route.v", *CHECKERS, HERE / "syw_port_route_tb.v"],
        test_module=test_module,
        test_dir=HERE,
    )


def run_route(name, n_links):
    run(
        name=name,
        toplevel="syw_route",
        sources=PRIMITIVES + [RTL / "syw_route.v", *CHECKERS],
        test_module="route_tests",
        test_dir=HERE,
        parameters={"N_LINKS": n_links},
    )


def test_port_in():
    run_port("port_tests")


def test_port_in_per_protocol():
    run_port("port_pp_tests")


def test_route():
    run_route("port_route_route", 24)


def test_route_small():
    run_route("port_route_route_n4", 4)


RAM_CASES = [
    # name, module, words, width, address bits, asap7 mapping, expected tiling
    ("route_copy", "syw_ram_1rw", 224, 36, 8, True, "2x1"),
    ("cell_data", "syw_ram_1rw", 2048, 256, 11, True, "8x1"),
    ("staging", "syw_ram_1r1w", 1024, 64, 10, True, "8x1"),
    ("rx_fifo", "syw_ram_1r1w", 64, 74, 6, True, "1x2"),
    ("descriptors", "syw_ram_1r1w", 1024, 24, 10, True, "8x1"),
    ("route_copy_model", "syw_ram_1rw", 224, 36, 8, False, "model"),
    ("staging_model", "syw_ram_1r1w", 1024, 64, 10, False, "model"),
    ("small_asap7", "syw_ram_1r1w", 64, 64, 6, True, "model"),
]


def test_ram():
    for name, module, words, width, address_bits, asap7, tiling in RAM_CASES:
        run(
            name=f"port_route_ram_{name}",
            toplevel=module,
            sources=[RTL / f"{module}.v", HERE / "asap7_macro_models.v"],
            test_module="ram_tests",
            test_dir=HERE,
            testcase="one_port_random" if module == "syw_ram_1rw" else "two_port_random",
            parameters={"WORDS": words, "WIDTH": width, "ADDR_W": address_bits},
            extra_args=["+define+SYW_ASAP7"] if asap7 else [],
            extra_env={"RAM_EXPECT": tiling},
        )


def test_fifo():
    run(
        name="port_route_fifo",
        toplevel="syw_fifo",
        sources=[RTL / "syw_fifo.v", RTL / "checkers" / "syw_fifo_check.sv"],
        test_module="ram_tests",
        test_dir=HERE,
        testcase="fifo_random",
        parameters={"WIDTH": 12, "DEPTH_LOG2": 3},
    )
