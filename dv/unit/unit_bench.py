import fcntl
import os
from dataclasses import dataclass, field
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("QDC_RTL_DIR", REPO / "rtl"))
COVERAGE = os.environ.get("QDC_COVERAGE") == "1"  # line and user coverage, built in a folder of its own
BUILD_ROOT = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build" / ("coverage" if COVERAGE else ""))).resolve()

# Submodules are found by file name in the RTL folder. Two compile jobs let several mutant builds share the machine.
VERILATOR_ARGS = ["-y", str(RTL), "--assert", "--x-assign", "unique", "--x-initial", "unique",
                  "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL", "--build-jobs", "2"]
if os.environ.get("QDC_OUTPUT_GROUPS"):
    VERILATOR_ARGS += ["--output-groups", os.environ["QDC_OUTPUT_GROUPS"]]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def coverage_plusargs(results_xml):
    """The coverage file of a run when coverage is on, beside its results file and named after it."""
    if not COVERAGE:
        return []
    path = Path(results_xml)
    data = path.with_name(path.name.replace("results", "coverage", 1)).with_suffix(".dat")
    return [f"+verilator+coverage+file+{data}"]


def checkers(pattern):
    """Checker modules of the RTL matching pattern, then their binds."""
    found = sorted((RTL / "checkers").glob(pattern))
    binds = [path for path in found if path.name.endswith("_bind.sv")]
    return [path for path in found if path not in binds] + binds


def require(paths, what):
    missing = [str(path) for path in paths if not path.exists()]
    if missing or not paths:
        pytest.fail(f"{what} cannot be tested, sources missing: {missing or 'all'}")
    return paths


def passing_filter(known, extra=""):
    """Every test of the module but the known issues."""
    return rf"^(?!.*\.(?:{'|'.join(known) or '^$'})$){extra}"


@dataclass
class UnitBench:
    top: str
    test_module: str
    test_dir: Path
    sources: list
    build_name: str
    random_seed: int = 7
    parameters: dict = field(default_factory=dict)
    extra_env: dict = field(default_factory=dict)

    @property
    def build_dir(self):
        return BUILD_ROOT / self.build_name

    def run(self, test_filter, results_name):
        runner = get_runner("verilator")

        # Tests of one bench may run at once on several pytest workers, so the first builds and the others wait.
        self.build_dir.mkdir(parents=True, exist_ok=True)
        with open(self.build_dir / ".lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            runner.build(sources=self.sources, hdl_toplevel=self.top, build_dir=self.build_dir,
                         parameters=self.parameters, build_args=VERILATOR_ARGS + (COVERAGE_ARGS if COVERAGE else []),
                         timescale=("1ns", "1ps"))
        # Each run writes its own coverage file beside its results, so runs of one build never overwrite each other.
        results = runner.test(
            hdl_toplevel=self.top,
            test_module=self.test_module,
            test_dir=self.test_dir,
            build_dir=self.build_dir,
            results_xml=str(self.build_dir / results_name),
            seed=1,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{self.random_seed}"]
            + coverage_plusargs(self.build_dir / results_name),
            extra_env=self.extra_env,
            test_filter=test_filter,
        )
        return get_results(results)

    def check(self, test_filter, what, results_name="results.xml"):
        total, failed = self.run(test_filter, results_name)
        assert total > 0 and failed == 0, f"{failed} of {total} {what} failed"


def known_issue_test(known, bench_of):
    """The expected-failure test of a runner's known issues, or None when it has none, so that pytest shows no
    skipped test."""
    if not known:
        return None

    @pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
    @pytest.mark.parametrize("name", sorted(known))
    def test_known_issue(name):
        total, failed = bench_of(name).run(rf"\.{name}$", f"results_{name}.xml")
        assert total == 1 and failed == 0, known[name]

    return test_known_issue
