import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

DV = Path(__file__).resolve().parent
REPO = DV.parent
COVERAGE = os.environ.get("QDC_COVERAGE") == "1"  # line and user coverage, built in a folder of its own
BUILD = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build" / ("coverage/dv_top" if COVERAGE else "dv_top"))).resolve()
FILELIST = Path(os.environ.get("QDC_FILELIST", REPO / "rtl" / "qdc_ddrc.f"))
SEED = int(os.environ.get("QDC_SEED", "1"))
RAND_RESET = os.environ.get("QDC_RAND_RESET", "2")  # 2 random initial state, 0 zeros for diagnosis
EXTRA_PLUSARGS = os.environ.get("QDC_PLUSARGS", "").split()
REUSE = os.environ.get("QDC_REUSE_BUILD") == "1"  # run against an existing build, for quick reruns
BUILD_JOBS = int(os.environ.get("QDC_BUILD_JOBS", "0")) or len(os.sched_getaffinity(0))
OUTPUT_GROUPS = os.environ.get("QDC_OUTPUT_GROUPS", "")  # Verilator --output-groups, its own default when empty
TOPLEVEL = "qdc_ddrc"

# Top-level tests by module. Each module under dv/tests owns its list.
TESTS = {
    "test_top": [
        "test_directed",
        "test_axi_errors",
        "test_random_mix",
        "test_random_same_line_storm",
        "test_two_merged_partials",
        "test_core_reset_mid_traffic",
        "test_apb_reset_mid_traffic",
        "test_enable_cleared_under_traffic",
        "test_single_device_failures",
        "test_two_device_failure",
        "test_poisoned_fill",
        "test_phy_fatal_late_burst",
        "test_phy_fatal_missing_burst",
        "test_rank_switch_in_faw",
        "test_throughput_random_read",
        "test_throughput_random_partitions",
        "test_throughput_sequential_read",
        "test_throughput_read_write",
    ],
    "test_partition": [
        "test_fairness_conflict_on_weight_4",
        "test_fairness_conflict_on_weight_1",
        "test_fairness_one_bank_group_on_weight_4",
        "test_fairness_one_bank_group_misses_reads_only",
        "test_fairness_one_bank_group_on_weight_1",
        "test_fairness_weights_6_2_2_2",
        "test_isolation_same_bank_refresh",
        "test_isolation_all_bank_refresh",
        "test_isolation_priority_reader_same_bank",
        "test_isolation_priority_reader_all_bank",
        "test_isolation_priority_reader_reads_only",
        "test_floor",
        "test_ceiling_beside_normal_partition",
        "test_reconfigure_at_ceiling",
        "test_act_limit",
        "test_reserve_raised_under_full_occupancy",
        "test_capped_writer_does_not_hold_write_mode",
        "test_write_miss_precharge_beside_read_hits",
        "test_floor_reads_beside_write_stream",
    ],
    "test_frontend": [
        "test_held_read",
        "test_held_write",
        "test_raw_requests_mix",
        "test_aw_before_w",
        "test_w_before_aw",
        "test_writes_after_phy_fatal",
        "test_reads_after_phy_fatal",
        "test_capped_read_credit_after_phy_fatal",
        "test_error_reads_within_reserves",
    ],
    "test_sched": [
        "test_hit_streak_cap",
        "test_hit_streak_cap_urgent",
        "test_forced_write_mode",
        "test_open_page_idle_timeout",
        "test_auto_precharge",
        "test_write_batches",
        "test_min_write_batch",
        "test_rh_threshold_two",
        "test_short_core_reset",
    ],
    "test_refresh": [
        "test_refresh_postponed_all_bank",
        "test_refresh_postponed_same_bank",
        "test_refresh_pull_in_all_bank",
        "test_refresh_pull_in_same_bank",
        "test_row_hammer_single_sided_same_bank_rfm",
        "test_row_hammer_single_sided_all_bank_rfm",
        "test_row_hammer_double_sided_same_bank_rfm",
        "test_row_hammer_double_sided_all_bank_rfm",
        "test_row_hammer_many_rows_same_bank_rfm",
        "test_row_hammer_many_rows_all_bank_rfm",
        "test_row_hammer_both_ranks_same_bank_rfm",
        "test_row_hammer_both_ranks_all_bank_rfm",
        "test_refresh_urgent_in_write_drain",
        "test_rfm_on_floor_read_row",
        "test_rank_switch_in_faw_with_refresh",
        "test_row_hits_until_refresh_urgent",
        "test_act_burst_after_refresh",
        "test_phy_fatal_with_write_queue_full",
    ],
    "test_ecc": [
        "test_ecc_single_device_log",
        "test_ecc_scrub_device_failure",
        "test_ecc_scrub_meets_host_writes",
        "test_ecc_uncorrectable_log",
        "test_ecc_poison_rules",
        "test_ecc_interrupt_enables",
        "test_ecc_clear_meets_event",
        "test_ecc_threshold_and_log_clear",
        "test_ecc_core_reset_clears_log",
        "test_ecc_ce_count_saturates",
    ],
    "test_scrub_smoke": [
        "test_scrub_corrects_stored_error",
        "test_scrub_keeps_host_writes",
        "test_scrub_wraps_at_capacity",
        "test_scrub_wraps_at_largest_capacity",
    ],
    "test_kill": [
        "test_line_round_trips",
        "test_return_buffer_full_release",
        "test_write_batch_under_read_stream",
    ],
    "test_counters": [
        "test_counters_against_traffic",
        "test_costs_change_at_window_boundary",
        "test_capped_cycles",
        "test_max_read_latency",
        "test_max_read_latency_saturates",
        "test_counter_registers",
        "test_counter_preset_crosses_halves",
    ],
    "test_progress": [
        "test_progress_writes_at_lowest_virtual_time",
        "test_progress_read_waits_on_far_ahead_writer",
        "test_progress_weights_15_and_1_mixed",
        "test_progress_read_waits_on_capped_writer",
        "test_progress_dropped_write_pick_then_capped",
    ],
    "test_scrub": [
        "test_scrub_corrects_single_device",
        "test_scrub_read_auto_precharge",
        "test_scrub_host_write_before_write_back",
        "test_scrub_uncorrectable_left_in_place",
        "test_scrub_fill_uncorrectable",
        "test_scrub_read_lost_to_phy_fatal",
        "test_scrub_walk_wraps_and_moves",
        "test_scrub_enable_and_interval",
        "test_scrub_not_charged",
        "test_scrub_with_host_traffic",
    ],
    "test_rowmiss": [
        "test_rowmiss_stolen_pre",
        "test_rowmiss_write_batch_keeps_read_row",
        "test_rowmiss_fill_withdrawn",
        "test_rowmiss_enable_cleared",
        "test_rowmiss_capped_reserver",
        "test_rowmiss_act_limited_reserver",
        "test_rowmiss_forced_write_on_read_row",
        "test_rowmiss_forced_write_beside_write_stream",
        "test_rowmiss_refresh_on_reserved_bank",
        "test_rowmiss_rfm_on_reserved_bank",
        "test_rowmiss_urgent_wants_reserved_bank",
        "test_rowmiss_hit_cap_meets_kept_row",
        "test_rowmiss_locked_write_closes_read_row",
        "test_rowmiss_writes_all_on_protected_bank",
        "test_rowmiss_reservation_lapses",
    ],
    "test_phy_ready": [
        "test_phy_ready_random_all_bank",
        "test_phy_ready_random_same_bank",
        "test_phy_ready_single_low_all_bank",
        "test_phy_ready_single_low_same_bank",
        "test_phy_ready_scrub_write_back_dropped",
    ],
    "test_init_state": [
        "test_init_state_mix",
        "test_init_state_events",
    ],
    "test_liveness": [
        "test_liveness_hit_cap_one",
        "test_liveness_hit_cap_three",
        "test_liveness_writes_beside_urgent_reader",
        "test_liveness_forced_batch_urgent_read",
        "test_liveness_auto_precharge_last_read",
    ],
    "test_limits": [
        "test_limits_zero_ceiling_refused",
        "test_limits_zero_act_limit_refused",
        "test_limits_capped_partial_write_forwarded",
        "test_limits_capped_row_miss_completes",
        "test_limits_act_limited_misses_leave_write_batch",
        "test_limits_act_limited_miss_leaves_hit_streak",
        "test_limits_act_limited_write_misses_start_no_batch",
        "test_limits_held_requests_postpone_no_refresh",
        "test_limits_held_partitions_random",
    ],
    "test_faults": [
        "test_pool_bits_on_reserve_take",
        "test_apb_after_short_core_reset",
        "test_error_write_beats_behind_full_b",
        "test_rfm_before_refresh_deadline",
        "test_rh_cfg_reserved_bits",
    ],
}

# Tests run from several random initial states with the same stimulus, whose command and response logs must match.
# The first state is the one every other test runs from, and its run keeps the test's own folder.
INITIAL_STATE_TESTS = {"test_init_state_mix", "test_init_state_events"}
INITIAL_STATES = [SEED + 1, SEED + 2, SEED + 3]

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {
    "test_isolation_all_bank_refresh": "with all-bank refresh the 10% reader's p99 latency is 124 cycles against 96.2",
    "test_isolation_priority_reader_all_bank":
        "with every reserve 0 and all-bank refresh the 10% reader's p99 latency is 141 cycles against 94.8",
}

CASES = [(module, name) for module, names in TESTS.items() for name in names]
SINGLE_CASES = [case for case in CASES if case[1] not in INITIAL_STATE_TESTS]
STATE_CASES = [case for case in CASES if case[1] in INITIAL_STATE_TESTS]


def locate(path, item):
    """A .f entry relative to the repository root, or else to the list's own folder."""
    for base in (REPO, path.parent):
        if (base / item).exists():
            return str((base / item).resolve())
    raise FileNotFoundError(f"{item} named in {path} does not exist")


def read_filelist(path):
    sources = []
    includes = []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes.extend(locate(path, item) for item in line[len("+incdir+") :].split("+") if item)
        elif line.startswith("-f "):
            nested_sources, nested_includes = read_filelist(Path(locate(path, line[3:].strip())))
            sources.extend(nested_sources)
            includes.extend(nested_includes)
        elif not line.startswith(("-", "+")):
            sources.append(locate(path, line))
    return sources, includes


def with_checkers(sources):
    """Adds the bound checker modules when the list leaves them out, so the assertions run."""
    checkers = sorted(str(path) for path in (REPO / "rtl" / "checkers").glob("*.sv"))
    listed = set(sources)
    binds = [path for path in checkers if path.endswith("_bind.sv")]
    modules = [path for path in checkers if path not in binds]
    return sources + [path for path in modules + binds if path not in listed]


def build_model():
    if not FILELIST.exists():
        pytest.fail(f"file list {FILELIST} is missing, so the top-level tests cannot run")
    sources, includes = read_filelist(FILELIST)
    sources = with_checkers(sources) + [str(DV / "top_access.vlt")]
    BUILD.mkdir(parents=True, exist_ok=True)

    # Compile once; pytest-xdist workers wait on the lock and reuse the build.
    runner = get_runner("verilator")
    if REUSE and (BUILD / TOPLEVEL).exists():
        return runner
    with open(BUILD / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=TOPLEVEL,
            build_dir=BUILD,
            build_args=[
                "--assert",
                "--x-assign",
                "unique",
                "--x-initial",
                "unique",
                "-Wno-fatal",
                "-O2",
                # Only the ports and the signals of top_access.vlt are visible to the tests. Public access to
                # every signal, which cocotb asks for, makes each cycle a quarter to a third slower.
                "--no-public-flat-rw",
                "--public-depth",
                "1",
                "--build-jobs",
                str(BUILD_JOBS),
            ]
            + (["--output-groups", OUTPUT_GROUPS] if OUTPUT_GROUPS else [])
            + (["--coverage-line", "--coverage-user"] if COVERAGE else []),
            timescale=("1ns", "1ps"),
        )
        fcntl.flock(lock, fcntl.LOCK_UN)
    return runner


@pytest.fixture(scope="session")
def sim_build():
    return build_model()


def run_case(sim_build, module, testcase, run=None, state=INITIAL_STATES[0]):
    for path in (DV, DV / "tests"):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    test_dir = BUILD / "runs" / (run or testcase)
    test_dir.mkdir(parents=True, exist_ok=True)
    command_log = test_dir / "commands.txt"
    response_log = test_dir / "responses.txt"
    command_log.unlink(missing_ok=True)
    response_log.unlink(missing_ok=True)
    results = sim_build.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        build_dir=BUILD,
        test_dir=test_dir,
        seed=SEED,
        plusargs=[f"+verilator+rand+reset+{RAND_RESET}", f"+verilator+seed+{state}"] + EXTRA_PLUSARGS
        + ([f"+verilator+coverage+file+{test_dir / 'coverage.dat'}"] if COVERAGE else []),
        extra_env={
            "QDC_SEED": str(SEED),
            "QDC_RESULTS": str(BUILD / "results.txt"),
            "COCOTB_REWRITE_ASSERTION_FILES": "test_*.py",
            "QDC_COMMAND_LOG": str(command_log),
            "QDC_RESPONSE_LOG": str(response_log),
        },
        timescale=("1ns", "1ps"),
        log_file=test_dir / "sim.log",
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase} failed, log in {test_dir}"


# The model is also built as a test of its own, which the longest-first order starts ahead of the tests that wait
# on it. A later build on the same worker finds everything up to date.
def test_build():
    build_model()
    assert (BUILD / TOPLEVEL).exists(), f"no simulator in {BUILD}"


@pytest.mark.parametrize("module,testcase", [case for case in SINGLE_CASES if case[1] not in KNOWN_ISSUES])
def test_top(sim_build, module, testcase):
    run_case(sim_build, module, testcase)


if any(case[1] in KNOWN_ISSUES for case in SINGLE_CASES):

    @pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
    @pytest.mark.parametrize("module,testcase", [case for case in SINGLE_CASES if case[1] in KNOWN_ISSUES])
    def test_top_known_issue(sim_build, module, testcase):
        run_case(sim_build, module, testcase)


# INITIAL STATES

def state_run(testcase, state):
    return testcase if state == INITIAL_STATES[0] else f"{testcase}_state{state}"


def read_log(path):
    lines = path.read_text().splitlines() if path.is_file() else []
    if not lines:
        raise FileNotFoundError(f"{path} is missing or empty, so the initial states cannot be compared")
    return lines


def first_difference(name, left_dir, right_dir):
    """None when both logs match, else the first differing line of each. Every log opens with its run's summary."""
    left = read_log(left_dir / name)
    right = read_log(right_dir / name)
    for index, (left_line, right_line) in enumerate(zip(left[1:], right[1:]), start=1):
        if left_line != right_line:
            return f"{name} line {index}: {left_line} against {right_line}"
    if len(left) != len(right):
        shorter, longer = (left, right) if len(left) < len(right) else (right, left)
        return f"{name}: one log ends after {len(shorter) - 1} lines, the other goes on with {longer[len(shorter)]}"
    if left[0] != right[0]:
        return f"{name} summary: {left[0]} against {right[0]}"
    return None


def known_issue_marks(testcase):
    if testcase in KNOWN_ISSUES:
        return [pytest.mark.xfail(reason="known issue, listed in the README", strict=False)]
    return []


# Every run must pass on its own, and every later state must issue the commands and return the responses of the
# first. A failed run is still compared, since its logs may show where the states part.
@pytest.mark.parametrize("module,testcase",
                         [pytest.param(*case, marks=known_issue_marks(case[1])) for case in STATE_CASES])
def test_top_initial_state(sim_build, module, testcase):
    if RAND_RESET != "2":
        pytest.fail(f"{testcase} needs random initial values, and QDC_RAND_RESET is {RAND_RESET}")
    problems = []
    for state in INITIAL_STATES:
        try:
            run_case(sim_build, module, testcase, state_run(testcase, state), state)
        except AssertionError as error:
            problems.append(f"initial state {state}: {error}")
    runs = BUILD / "runs"
    first = runs / state_run(testcase, INITIAL_STATES[0])
    for state in INITIAL_STATES[1:]:
        for name in ("commands.txt", "responses.txt"):
            try:
                difference = first_difference(name, first, runs / state_run(testcase, state))
            except FileNotFoundError as error:
                difference = str(error)
            if difference:
                problems.append(f"initial state {INITIAL_STATES[0]} against {state}, {difference}")
    assert not problems, "\n".join(problems)
