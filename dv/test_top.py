# =============================================================================
# test_top.py : Verilator build and cocotb runs of csw_top
# =============================================================================

import hashlib
import os
import re
import shlex
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest
import cocotb_tools.runner
from cocotb_tools.runner import VerilatorControlFile, get_runner

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
DV_DIR     = Path(__file__).resolve().parent
REPO_DIR   = DV_DIR.parent
TESTS_DIR  = DV_DIR / "tests"
TOPLEVEL   = "csw_top"
WAIVERS    = REPO_DIR / "syn" / "lint_waivers.vlt"
BUILD      = os.environ.get("BUILD", "").strip()
SEED       = int(os.environ.get("SEED", "1") or "1")
SELECTION  = [name for name in re.split(r"[\s,]+", os.environ.get("TESTS", "")) if name]
KNOWN      = DV_DIR / "known_failures.txt"
JOBS       = max(1, int(os.environ.get("CSW_JOBS", "0") or "0") or min(8, os.cpu_count() or 1))
COVERAGE   = os.environ.get("CSW_COVERAGE", "") not in ("", "0")
COVER_BIND = DV_DIR / "cover" / "csw_cover.sv"

# Processor seconds of each module at seed 1, long ones first so the pool finishes early
MODULE_COST = {
    "test_starvation":       120,
    "test_cfg_space":        119,
    "test_errors":            92,
    "test_link_down":         75,
    "test_err_report":        69,
    "test_reads":             65,
    "test_posted":            61,
    "test_pm_msgs":           58,
    "test_ordering_cases":    52,
    "test_random":            50,
    "test_reset":             49,
    "test_targets":           48,
    "test_stale_link":        45,
    "test_posted_returns":    45,
    "test_fc_edges":          45,
    "test_broadcast":         43,
    "test_rc_enum":           38,
    "test_completion_rate":   34,
    "test_hotplug":           32,
    "test_routing":           30,
    "test_intx":              28,
    "test_cut_tlps":          23,
    "test_pair_rate":         22,
    "test_pair_link_rate":    21,
    "test_dma_writes":        20,
    "test_pair_link_down":    14,
    "test_fc_growth":          7,
    "test_store_recycle":      4,
}

# Small output files and -O1 keep the C++ build parallel and short, because the
# simulation time is spent in Python. UNOPTFLAT is off because it flags packed
# vectors whose bits come from different units; real loops still stop the run
# (no convergence) and fail make elab.
VERILATOR_ARGS = [
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-Wno-UNOPTFLAT",
    "--output-split", "4000",
    "--output-split-cfuncs", "400",
    "-CFLAGS", "-O1",
]

# Line coverage also gives the if and else arms as branch points. The cover
# points are bound in only here, so the plain test build stays as shipped.
if COVERAGE:
    VERILATOR_ARGS += ["--coverage-line", "--coverage-user"]

cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = JOBS

for entry in (str(DV_DIR), str(TESTS_DIR)):
    if entry not in sys.path:
        sys.path.insert(0, entry)


# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
def rtl_dir() -> Path:
    given = Path(os.environ.get("CSW_RTL_DIR", "rtl"))
    if given.is_absolute():
        return given
    if (Path.cwd() / given).is_dir():
        return (Path.cwd() / given).resolve()
    return (REPO_DIR / given).resolve()


def file_list(directory: Path) -> tuple[list[Path], list[Path]]:
    sources = []
    includes = []
    for line in (directory / "csw.f").read_text().splitlines():
        line = re.sub(r"(//|#).*", "", line).strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes += [directory / part for part in line[len("+incdir+"):].split("+") if part]
        elif not line.startswith(("-", "+")):
            sources.append(directory / line)
    if COVERAGE:
        sources.append(COVER_BIND)
    return sources, includes


def build_dir(directory: Path) -> Path:
    key = hashlib.sha1(f"{BUILD}|{directory}|{'coverage' if COVERAGE else ''}".encode()).hexdigest()[:12]
    return REPO_DIR / "build" / f"sim-{key}"


# -----------------------------------------------------------------------------
# Test selection
# -----------------------------------------------------------------------------
def all_modules() -> list[str]:
    return sorted(path.stem for path in TESTS_DIR.glob("test_*.py"))


def selected() -> dict[str, list[str] | None]:
    modules = all_modules()
    if not SELECTION:
        return {module: None for module in modules}

    chosen: dict[str, list[str] | None] = {}
    for name in SELECTION:
        stem = name.removesuffix(".py").split(".")[-1]
        if stem in modules:
            chosen[stem] = None
            continue
        owners = [
            module for module in modules
            if re.search(rf"^async def {re.escape(name)}\b", (TESTS_DIR / f"{module}.py").read_text(), re.M)
        ]
        if not owners:
            chosen.setdefault(f"unknown:{name}", None)
        for module in owners:
            if module not in chosen or chosen[module] is not None:
                chosen.setdefault(module, [])
                chosen[module].append(name)
    return chosen


SELECTED = selected()


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def coverage_file(directory: Path, module: str) -> Path:
    return directory / "coverage" / f"{module}.dat"


def sim_plusargs(directory: Path, module: str) -> list[str]:
    """Random initial state from SEED, and a fresh coverage file when enabled."""
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
    if COVERAGE:
        data = coverage_file(directory, module)
        data.unlink(missing_ok=True)
        data.parent.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    return plusargs


def run_module(runner, directory: Path, module: str, names: list[str] | None) -> Path:
    results = directory / f"{module}.results.xml"
    results.unlink(missing_ok=True)
    plusargs = sim_plusargs(directory, module)
    test_filter = None
    if names:
        test_filter = r"\.(" + "|".join(re.escape(name) for name in names) + r")$"
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            build_dir=directory,
            test_dir=directory / module,
            results_xml=str(results),
            seed=SEED,
            test_filter=test_filter,
            plusargs=plusargs,
            log_file=directory / f"{module}.log",
        )
    except BaseException:
        # The runner exits on failed tests; the results file tells the rest.
        pass
    return results


@pytest.fixture(scope="session")
def suite():
    directory = rtl_dir()
    sources, includes = file_list(directory)
    if WAIVERS.is_file():
        sources = [VerilatorControlFile(WAIVERS)] + sources
    out = build_dir(directory)
    runner = get_runner("verilator")
    try:
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=TOPLEVEL,
            build_args=VERILATOR_ARGS + shlex.split(BUILD),
            build_dir=out,
            timescale=("1ps", "1ps"),
            log_file=out / "build.log",
        )
    except RuntimeError:
        errors = [line for line in (out / "build.log").read_text(errors="replace").splitlines() if "Error" in line]
        pytest.fail("Verilator build failed:\n" + "\n".join(errors[:20]), pytrace=False)

    modules = [module for module in SELECTED if not module.startswith("unknown:")]
    modules.sort(key=lambda module: -MODULE_COST.get(module, 50))
    pool = ThreadPoolExecutor(max_workers=JOBS)
    futures = {}
    for module in modules:
        futures[module] = pool.submit(run_module, get_runner("verilator"), out, module, SELECTED[module])
    yield out, futures
    pool.shutdown(wait=True)


# -----------------------------------------------------------------------------
# One pytest test per cocotb module
# -----------------------------------------------------------------------------
def known_failures() -> dict[str, str]:
    """Test cases that fail on the design as built, each with its reason."""
    known = {}
    if KNOWN.is_file():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def report(results: Path) -> tuple[int, list[str], list[str]]:
    if not results.is_file():
        return 0, ["no results file: the simulator did not finish"], []
    known = known_failures()
    count = 0
    failures = []
    expected = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        count += 1
        for bad in list(case.iter("failure")) + list(case.iter("error")):
            message = bad.get("message") or (bad.text or "").strip()[:300]
            target = expected if case.get("name") in known else failures
            target.append(f"{case.get('name')}: {message}")
    return count, failures, expected


@pytest.mark.parametrize("module", list(SELECTED))
def test_module(module, suite, capsys):
    assert not module.startswith("unknown:"), f"no cocotb test or module named {module.split(':', 1)[1]}"

    out, futures = suite
    results = futures[module].result()
    count, failures, expected = report(results)
    log = out / f"{module}.log"
    text = log.read_text(errors="replace") if log.is_file() else ""

    figures = [line.split("TARGET", 1)[1] for line in text.splitlines() if "TARGET " in line]
    if figures:
        with capsys.disabled():
            for line in figures:
                print(f"\n{module}: TARGET{line}", end="")
            print()

    # Simulator errors (assertions, $stop) end the run before cocotb reports them
    stops = [line.strip() for line in text.splitlines() if "%Error" in line][:5]
    where = f"see {log.relative_to(REPO_DIR)}"
    assert count > 0, f"{module} ran no test; {where}\n" + "\n".join(stops)
    assert not failures and not stops, f"{module} failed, {where}:\n" + "\n".join(stops + failures)
    if COVERAGE:
        assert coverage_file(out, module).is_file(), f"{module} wrote no coverage data; {where}"
    if expected:
        pytest.xfail("known failures listed in dv/known_failures.txt:\n" + "\n".join(expected))
