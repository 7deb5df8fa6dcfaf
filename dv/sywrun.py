import argparse
import fcntl
import os
import sys
import time
import uuid
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"

# SYW_COVERAGE=1 builds into build/cov with line, branch and cover property
# counters and writes one coverage file per run
COVERAGE = os.environ.get("SYW_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split", "5000", "--output-split-cfuncs", "500"]

# the instrumented models are compiled at -O1 in place of the -Os of
# verilated.mk, which takes far longer on the full-size model
if COVERAGE:
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O1 OPT_GLOBAL=-O1"


def rtl_files(list_name="syw.f"):
    """Sources named in an rtl/ file list, in order."""
    files = []
    for line in (RTL / list_name).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#") and not line.startswith("+"):
            files.append(ROOT / line)
    return files


def build(name, toplevel, sources, parameters=None, extra_args=(), jobs=None):
    """Build `toplevel` into build/<name>, or build/cov/<name> under
    SYW_COVERAGE=1, and return its runner. Runs that share a folder take
    turns, and every one after the first finds the model up to date."""
    build_dir = ROOT / "build" / ("cov" if COVERAGE else "") / name
    build_dir.mkdir(parents=True, exist_ok=True)
    wait_for_background_build(name)
    if COVERAGE:
        # Verilator 5.052 records branch points under --coverage-line
        extra_args = [*COVERAGE_ARGS, *extra_args]
    runner = get_runner("verilator")
    if jobs:
        # the runner takes its make -j from this module constant
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[str(s) for s in sources],
            includes=[str(RTL / "include")],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            build_args=[
                "--assert",
                "--x-initial",
                "unique",
                "--x-assign",
                "unique",
                "-Wno-fatal",
                "-O2",
                *extra_args,
            ],
            build_dir=build_dir,
            always=False,
        )
    return runner


def wait_for_background_build(name):
    """Wait for the background build of make test or make coverage, named by
    SYW_BACKGROUND_BUILD=<name>:<file of its exit code>. A failed build fails
    the run here, so that no run starts a second build of its own."""
    model, _, status = os.environ.get("SYW_BACKGROUND_BUILD", "").partition(":")
    if model != name or not status:
        return
    status = Path(status)
    while not status.is_file():
        time.sleep(5)
    code = status.read_text().strip()
    if code != "0":
        raise RuntimeError(f"background build of {name} failed (exit {code or 'unknown'}), see its log beside {status}")


def run(
    name,
    toplevel,
    sources,
    test_module,
    test_dir,
    parameters=None,
    testcase=None,
    seed=1,
    extra_args=(),
    extra_env=None,
    python_path=(),
):
    """Build `toplevel` into build/<name> and run `test_module` from `test_dir`.

    Fails (raises) when the build fails, when the simulator stops early or when
    any test in the module fails."""
    runner = build(name, toplevel, sources, parameters, extra_args)
    build_dir = runner.build_dir
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        coverage_dir = build_dir / "coverage"
        coverage_dir.mkdir(exist_ok=True)
        # a list of test cases would make an overlong file name, so it is counted
        cases = testcase if isinstance(testcase, str) else f"{len(testcase)}cases" if testcase else "all"
        stem = f"{test_module}.{cases}.seed{seed}.{uuid.uuid4().hex[:8]}"
        coverage_file = coverage_dir / f"{stem}.dat"
        (coverage_dir / f"{stem}.expected").write_text(f"{toplevel} {test_module} {testcase or 'all'}\n")
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    # the runner gives the simulator this process's sys.path as PYTHONPATH
    for path in (test_dir, ROOT / "dv", *python_path):
        if str(path) not in sys.path:
            sys.path.append(str(path))
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=test_dir,
        build_dir=build_dir,
        testcase=testcase,
        seed=seed,
        results_xml=str(build_dir / f"{test_module}.{os.getpid()}.results.xml"),
        plusargs=plusargs,
        extra_env=extra_env or {},
    )
    if COVERAGE:
        assert coverage_file.is_file(), f"{test_module}: no coverage file {coverage_file}"
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} tests failed"


def top_sources():
    return rtl_files() + rtl_files("syw_check.f")


def build_top(n_links, jobs=None):
    """Build the syw_top model that run_top uses for `n_links` links."""
    return build(f"top{n_links}", "syw_top", top_sources(), {"N_LINKS": n_links}, jobs=jobs)


def run_top(test_module, test_dir, n_links, seed=1, testcase=None):
    """Run a cocotb module against syw_top with every bound checker, with the
    model and testbench packages on the path. Every module of one size shares
    the model in build/top<n_links>."""
    dv = ROOT / "dv"
    run(
        name=f"top{n_links}",
        toplevel="syw_top",
        sources=top_sources(),
        test_module=test_module,
        test_dir=test_dir,
        parameters={"N_LINKS": n_links},
        testcase=testcase,
        seed=seed,
        extra_env={"SYW_N_LINKS": str(n_links)},
        python_path=(dv / "model", dv / "tb"),
    )


# make coverage builds the full-size model ahead of its tests
if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-top", type=int, required=True, metavar="N_LINKS")
    parser.add_argument("--jobs", type=int, default=None)
    arguments = parser.parse_args()
    build_top(arguments.build_top, arguments.jobs)
