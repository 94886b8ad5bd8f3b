"""Smoke tests of the partition accounting unit, with expected values worked from the specification's rules."""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

NUM_PART = 16
CLK_PS = 3080
SEED = int(os.environ.get("QDC_SEED", "1"))


class Bench:
    def __init__(self, dut, window_len=300, act_window=16, act_cost=8, pre_cost=8):
        self.dut = dut
        self.cycle = 0
        self.weight = [1] * NUM_PART
        self.floor = [0] * NUM_PART
        self.ceil = [100] * NUM_PART
        self.act_limit = [255] * NUM_PART
        Clock(dut.clk, CLK_PS, unit="ps").start()
        dut.window_len.value = window_len
        dut.act_window.value = act_window
        dut.act_cost.value = act_cost
        dut.pre_cost.value = pre_cost
        dut.init_done.value = 0
        self.apply_part_cfg()
        self.drive()

    def apply_part_cfg(self):
        pack = lambda values, width: sum(value << (width * part) for part, value in enumerate(values))  # noqa: E731
        self.dut.weight.value = pack(self.weight, 4)
        self.dut.floor_pct.value = pack(self.floor, 7)
        self.dut.ceil_pct.value = pack(self.ceil, 7)
        self.dut.act_limit.value = pack(self.act_limit, 8)

    def drive(self, backlogged=(), col=None, rows=(), init_done=None):
        """col is (part, write, scrub); rows holds up to two (part, act, charged)."""
        dut = self.dut
        dut.backlogged.value = sum(1 << part for part in backlogged)
        dut.col_valid.value = col is not None
        if col is not None:
            dut.col_part.value, dut.col_write.value, dut.col_scrub.value = col
        row_valid = row_act = row_charged = row_part = 0
        for lane, (part, act, charged) in enumerate(rows):
            row_valid |= 1 << lane
            row_act |= int(act) << lane
            row_charged |= int(charged) << lane
            row_part |= part << (4 * lane)
        dut.row_valid.value = row_valid
        dut.row_act.value = row_act
        dut.row_charged.value = row_charged
        dut.row_part.value = row_part
        if init_done is not None:
            dut.init_done.value = init_done

    async def reset(self):
        self.dut.rst_ni.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.dut.rst_ni.value = 1

    async def step(self, **inputs):
        """Drives one cycle's inputs after the rising edge and samples the outputs at the falling edge."""
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.drive(**inputs)
        await FallingEdge(self.dut.clk)
        dut = self.dut
        order_word = int(dut.order.value)
        order = [(order_word >> (4 * k)) & 0xF for k in range(NUM_PART)]
        assert sorted(order) == list(range(NUM_PART)), f"order {order} is not a permutation at cycle {self.cycle}"
        return {
            "window_end": int(dut.window_end.value),
            "order": order,
            "urgent": int(dut.urgent.value),
            "capped": int(dut.capped.value),
            "act_limited": int(dut.act_limited.value),
        }

    async def start(self, idle_cycles=8):
        """Idle cycles before INIT_DONE, then the cycle in which it rises. Returns that cycle."""
        for _ in range(idle_cycles):
            out = await self.step(init_done=0)
            assert not out["window_end"], "window end before INIT_DONE"
        out = await self.step(init_done=1)
        assert out["window_end"], "no boundary in the cycle in which INIT_DONE rises"
        return self.cycle


@cocotb.test()
async def window_and_ceiling(dut):
    window_len = 300
    bench = Bench(dut, window_len=window_len)
    bench.ceil[3] = 10
    bench.apply_part_cfg()
    await bench.reset()
    rise = await bench.start()

    # 10% of 8 x 300 clocks is 240 clocks, exactly 30 RDs of 8.
    limit_rds = 10 * 8 * window_len // (100 * 8)
    capped_at = None
    rds = 0
    pulses = []
    last_rd_cycle = None
    for _ in range(2 * window_len):
        col = (3, 0, 0) if capped_at is None else None
        out = await bench.step(backlogged=[3], col=col)
        if col is not None:
            rds += 1
            if rds == limit_rds:
                last_rd_cycle = bench.cycle
        if out["window_end"]:
            pulses.append(bench.cycle)
        if out["capped"] >> 3 & 1 and capped_at is None:
            capped_at = bench.cycle
            assert rds >= limit_rds, f"capped after {rds} RDs, below the limit of {limit_rds}"
            assert capped_at <= last_rd_cycle + 3, f"capped {capped_at - last_rd_cycle} cycles after the limit"
        if capped_at is not None and bench.cycle < rise + window_len:
            assert out["capped"] >> 3 & 1, "capped bit dropped inside the window"
        if bench.cycle == rise + window_len + 2:
            assert not out["capped"] >> 3 & 1, "capped bit kept into the next window"
    assert capped_at is not None, "partition 3 never capped"
    assert pulses == [rise + window_len, rise + 2 * window_len], f"window ends at {pulses}, INIT_DONE at {rise}"

    # Scrub reads are not charged.
    for _ in range(2 * limit_rds):
        out = await bench.step(backlogged=[3], col=(3, 0, 1))
    assert not out["capped"] >> 3 & 1, "scrub reads were charged"


@cocotb.test()
async def activation_limit(dut):
    act_window = 16
    bench = Bench(dut, window_len=300, act_window=act_window)
    bench.act_limit[6] = 3
    bench.apply_part_cfg()
    await bench.reset()
    rise = await bench.start()

    # Three ACTs in the first ACT window, from its second cycle.
    limited_at = None
    for index in range(act_window + 4):
        rows = [(6, 1, 1)] if index in (1, 2, 3) else [(6, 0, 1)]
        out = await bench.step(backlogged=[6], rows=rows)
        limited = out["act_limited"] >> 6 & 1
        if limited and limited_at is None:
            limited_at = bench.cycle
        if bench.cycle < rise + 4:
            assert not limited, "ACT limit set before the third ACT"
        if rise + 8 <= bench.cycle <= rise + act_window:
            assert limited, "ACT limit not held to the end of its ACT window"
    assert limited_at is not None and limited_at <= rise + 4 + 4, f"ACT limit set at {limited_at}, third ACT at {rise + 4}"
    assert not out["act_limited"] >> 6 & 1, "ACT limit kept past its ACT window"


@cocotb.test()
async def weighted_order(dut):
    # Partitions 1 and 2 saturate with weights 2 and 1, and a small scheduler serves the first of
    # them in the order, one RD a cycle. The 24-bit virtual times wrap about every 500 cycles.
    bench = Bench(dut, window_len=100000)
    bench.weight[1] = 2
    bench.weight[2] = 1
    bench.apply_part_cfg()
    await bench.reset()
    await bench.start()

    served = {1: 0, 2: 0}
    out = await bench.step(backlogged=[1, 2])
    warmup = 200
    for index in range(3000 + warmup):
        position = {part: out["order"].index(part) for part in (1, 2)}
        part = 1 if position[1] < position[2] else 2
        out = await bench.step(backlogged=[1, 2], col=(part, 0, 0))
        if index >= warmup:
            served[part] += 1
    share = served[1] / (served[1] + served[2])
    assert abs(share - 2 / 3) < 0.02, f"weight-2 partition got {share:.3f} of the RDs, {served}"


@cocotb.test()
async def floor_urgency(dut):
    bench = Bench(dut, window_len=100000)
    bench.floor[5] = 50
    bench.floor[7] = 50
    bench.apply_part_cfg()
    await bench.reset()
    await bench.start()

    # Partition 5 waits unserved while partition 1 is served; partition 7 has a floor but no work.
    for _ in range(20):
        out = await bench.step(backlogged=[1, 5], col=(1, 0, 0))
    assert out["urgent"] >> 5 & 1, "backlogged partition below its floor is not urgent"
    assert not out["urgent"] >> 7 & 1, "partition without work is urgent"
    assert out["order"][0] == 5, f"urgent partition not first: {out['order']}"

    # Served every cycle, it passes 50% of the clocks and stops being urgent.
    for _ in range(40):
        out = await bench.step(backlogged=[1, 5], col=(5, 0, 0))
    assert not out["urgent"] >> 5 & 1, "partition above its floor still urgent"


@cocotb.test()
async def idle_rejoin(dut):
    # Partition 3 stays idle while 1 and 2 wrap their 24-bit virtual times several times, then joins.
    # Held level with the others, it takes a third of the RDs from then on, neither a burst nor nothing.
    bench = Bench(dut, window_len=100000)
    await bench.reset()
    await bench.start()

    def first_of(order, parts):
        return min(parts, key=order.index)

    out = await bench.step(backlogged=[1, 2])
    for _ in range(4000):
        out = await bench.step(backlogged=[1, 2], col=(first_of(out["order"], (1, 2)), 0, 0))

    # The order takes five cycles to see partition 3, which then ties with the partition at Vmin.
    served = {1: 0, 2: 0, 3: 0}
    first_service = None
    for index in range(600):
        part = first_of(out["order"], (1, 2, 3))
        out = await bench.step(backlogged=[1, 2, 3], col=(part, 0, 0))
        served[part] += 1
        if part == 3 and first_service is None:
            first_service = index
            assert first_service <= 10, f"rejoining partition first served after {first_service} cycles"
        if index == 100:
            assert 20 <= served[3] <= 50, f"rejoining partition got {served[3]} of the first 100 RDs"
    share = served[3] / sum(served.values())
    assert abs(share - 1 / 3) < 0.03, f"rejoining partition got {share:.3f} of the RDs, {served}"


@cocotb.test()
async def settings_at_boundary(dut):
    # Window lengths written mid-window take effect at the next accounting boundary. The ACT window
    # running at that boundary keeps its length, and the next one takes the new length.
    bench = Bench(dut, window_len=300, act_window=16)
    bench.act_limit[6] = 1
    bench.apply_part_cfg()
    await bench.reset()
    rise = await bench.start()

    pulses = []
    act_cycle = rise + 306  # second cycle of the first 40-cycle ACT window, which starts at rise + 305
    limited = {}
    while bench.cycle < rise + 900:
        if bench.cycle == rise + 100:
            dut.window_len.value = 500
            dut.act_window.value = 40
        rows = [(6, 1, 1)] if bench.cycle + 1 == act_cycle else []
        out = await bench.step(backlogged=[6], rows=rows)
        if out["window_end"]:
            pulses.append(bench.cycle - rise)
        limited[bench.cycle - rise] = out["act_limited"] >> 6 & 1
    assert pulses == [300, 800], f"window ends at {pulses} cycles after INIT_DONE, expected [300, 800]"
    assert not limited[306], "ACT limit set in the cycle of the ACT"
    assert all(limited[offset] for offset in range(311, 345)), "ACT limit not held through the 40-cycle window"
    assert not limited[350], "ACT limit kept past the 40-cycle window"


# RUNNER
def test_part_acct_smoke():
    from cocotb_tools.runner import get_results, get_runner

    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    from unit_bench import BUILD_ROOT, COVERAGE, COVERAGE_ARGS, coverage_plusargs

    here = Path(__file__).resolve().parent
    rtl = Path(os.environ.get("QDC_RTL_DIR", here.parents[2] / "rtl"))
    build_root = BUILD_ROOT
    sources = [
        rtl / "qdc_pkg.sv",
        rtl / "qdc_part_order.sv",
        rtl / "qdc_part_acct.sv",
        rtl / "checkers" / "qdc_part_acct_checker.sv",
        rtl / "checkers" / "qdc_part_acct_bind.sv",
        here / "qdc_part_acct_tb.sv",
    ]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="qdc_part_acct_tb",
        build_dir=build_root / "acct_smoke",
        build_args=["--assert", "-Wno-fatal", "--build-jobs", "2"] + (COVERAGE_ARGS if COVERAGE else []),
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_part_acct_smoke",
        hdl_toplevel="qdc_part_acct_tb",
        build_dir=build_root / "acct_smoke",
        test_dir=here,
        seed=SEED,
        results_xml=str(build_root / "acct_smoke" / "results.xml"),
        plusargs=coverage_plusargs(build_root / "acct_smoke" / "results.xml"),
    )
    total, failed = get_results(results)
    assert total == 6 and failed == 0, f"{failed} of {total} smoke tests failed"
