from bisect import bisect_right
from collections import defaultdict
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from qdc_tb.device_model import CMD_ACT, CMD_PRE, CMD_RD, CMD_WR
from qdc_tb.part_model import COLUMN_COST, NUM_PART, SLOTS, AcctCfg, OrderModel, PartCfg, inv_weight, is_urgent

NUM_LANE = 4
QUEUE_DEPTH = 64

# Cycles the outputs may trail the charges they follow. The floor and ceiling bounds allow six to eight cycles of
# charges for the unit and the scheduler together, so the unit alone must fit well inside this.
OUTPUT_LATENCY = 6
BOUNDARY_SLACK = 3
ORDER_HISTORY = 8  # cycles over which the model's order of a pair must hold before the design's is checked
ORDER_MARGIN_CYCLES = 16  # virtual-time gap, in cycles of the largest charge, that pipeline timing cannot close


@dataclass
class Issue:
    cmd: int
    part: int
    charged: bool = True
    scrub: bool = False


@dataclass
class Sample:
    cycle: int
    order: list
    urgent: int
    capped: int
    act_limited: int
    window_end: bool
    backlogged: list


class AcctBench:
    """Drives tc_issue and the queue entries of qdc_part_acct and keeps the charges it has driven.

    Cycle n is the n-th rising edge after reset. Inputs driven before edge n are counted as charges of cycle n,
    and outputs are read after edge n as the samples of cycle n.
    """

    def __init__(self, dut, acct=None, parts=None):
        self.dut = dut
        self.acct = acct or AcctCfg(window_len=1000, act_window=100)
        self.parts = parts or [PartCfg() for _ in range(NUM_PART)]
        self.cycle = 0
        self.init_cycle = None
        self.charges = defaultdict(list)  # part -> [(cycle, clocks)]
        self.charge_cycles = defaultdict(list)  # part -> cycles of its charges, and the running sum after each
        self.charge_sums = defaultdict(list)
        self.acts = defaultdict(list)  # part -> [cycle]
        self.samples = []
        self.pulses = []
        self.backlog = [0] * NUM_PART  # entries per partition, read queue first
        self.issue_log = []
        self.vt_model = OrderModel(parts=self.parts, acct=self.acct)
        self.vt_history = []  # (cycle, virtual times, backlogged) after each cycle's charges
        self.early_orders = []  # cycles before INIT_DONE whose order was not a permutation

    # START

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        for name in ("issue_valid_i", "issue_cmd_i", "issue_part_i", "issue_charged_i", "issue_scrub_i",
                     "rq_valid_i", "rq_part_i", "wq_valid_i", "wq_part_i"):
            getattr(dut, name).value = 0
        self.drive_config()
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await self.step()
        dut.init_done_i.value = 1
        await self.step()
        self.init_cycle = self.cycle

    def drive_config(self):
        dut = self.dut
        dut.window_len_i.value = self.acct.window_len
        dut.act_window_i.value = self.acct.act_window
        dut.act_cost_i.value = self.acct.act_cost
        dut.pre_cost_i.value = self.acct.pre_cost
        dut.part_cfg_i.value = sum(cfg.word() << (32 * part) for part, cfg in enumerate(self.parts))

    # ONE CYCLE

    def _drive_backlog(self):
        valid = [0, 0]
        parts = [0, 0]
        slots = [0, 0]
        for part in range(NUM_PART):
            for _ in range(self.backlog[part]):
                queue = 0 if slots[0] < QUEUE_DEPTH else 1
                if slots[queue] >= QUEUE_DEPTH:
                    raise AssertionError("backlog larger than both queues")
                valid[queue] |= 1 << slots[queue]
                parts[queue] |= part << (4 * slots[queue])
                slots[queue] += 1
        self.dut.rq_valid_i.value = valid[0]
        self.dut.rq_part_i.value = parts[0]
        self.dut.wq_valid_i.value = valid[1]
        self.dut.wq_part_i.value = parts[1]

    def _drive_issues(self, issues):
        valid = cmd = part = charged = scrub = 0
        for lane, issue in issues.items():
            valid |= 1 << lane
            cmd |= issue.cmd << (4 * lane)
            part |= issue.part << (4 * lane)
            charged |= int(issue.charged) << lane
            scrub |= int(issue.scrub) << lane
        dut = self.dut
        dut.issue_valid_i.value = valid
        dut.issue_cmd_i.value = cmd
        dut.issue_part_i.value = part
        dut.issue_charged_i.value = charged
        dut.issue_scrub_i.value = scrub

    def _record(self, issues, cycle):
        for lane, issue in issues.items():
            self.issue_log.append((cycle, lane, issue))
            if lane == 0 and issue.cmd in (CMD_RD, CMD_WR) and not (issue.scrub and issue.cmd == CMD_RD):
                self._charge(issue.part, cycle, COLUMN_COST)
            # Row commands of scrub reads and of the scrub write-back come with the charged bit clear
            elif lane in (1, 2) and issue.cmd == CMD_ACT and issue.charged:
                self._charge(issue.part, cycle, self.acct.act_cost)
                self.acts[issue.part].append(cycle)
            elif lane in (1, 2) and issue.cmd == CMD_PRE and issue.charged:
                self._charge(issue.part, cycle, self.acct.pre_cost)

    def _charge(self, part, cycle, clocks):
        self.vt_model.charge(part, clocks)
        self.charges[part].append((cycle, clocks))
        sums = self.charge_sums[part]
        self.charge_cycles[part].append(cycle)
        sums.append((sums[-1] if sums else 0) + clocks)

    async def step(self, issues=None):
        """Drive one cycle's commands (lane -> Issue) with the current backlog and sample the outputs after it."""
        issues = issues or {}
        self._drive_issues(issues)
        self._drive_backlog()
        backlogged = [count > 0 for count in self.backlog]
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        self._record(issues, self.cycle)
        self.vt_model.clamp(backlogged)
        self.vt_history.append((self.cycle, list(self.vt_model.vt), backlogged))
        await FallingEdge(self.dut.clk_i)
        sample = self._sample(backlogged)
        self.samples.append(sample)
        # The pulse that goes with INIT_DONE lets the register file apply a commit before the first window.
        if sample.window_end and self.init_cycle is not None and self.cycle > self.init_cycle + 1:
            self.pulses.append(self.cycle)
        self._check_sample(sample)
        return sample

    def _sample(self, backlogged):
        dut = self.dut
        word = int(dut.order_o.value)
        return Sample(
            self.cycle,
            [(word >> (4 * position)) & 0xF for position in range(NUM_PART)],
            int(dut.urgent_o.value),
            int(dut.capped_o.value),
            int(dut.act_limited_o.value),
            bool(int(dut.window_end_o.value)),
            backlogged,
        )

    def _check_sample(self, sample):
        # The scheduler is held until INIT_DONE, so the order is checked from then on.
        if self.init_cycle is None:
            if sorted(sample.order) != list(range(NUM_PART)):
                self.early_orders.append(sample.cycle)
            return
        assert sorted(sample.order) == list(range(NUM_PART)), f"cycle {sample.cycle}: order {sample.order} " \
            "is not a permutation"
        seen_normal = False
        for part in sample.order:
            urgent = (sample.urgent >> part) & 1
            assert not (urgent and seen_normal), f"cycle {sample.cycle}: urgent partition {part} after a " \
                f"partition that is not urgent in {sample.order} (urgent {sample.urgent:#06x})"
            seen_normal |= not urgent

    # MODEL VIEW

    def window_starts(self):
        """First cycle of each accounting window, from init and the window-end pulses.

        The pulse is high in a window's last cycle, and a command on tc_issue in that cycle is charged to the
        window. Such a command is driven here before the edge after the pulse's sample, so it counts a cycle later.
        """
        return [self.init_cycle + 1] + [pulse + 2 for pulse in self.pulses]

    def window_start(self, cycle):
        starts = self.window_starts()
        return starts[bisect_right(starts, cycle) - 1]

    def usage(self, part, first, last):
        """Charges of a partition in cycles first to last, both included."""
        cycles = self.charge_cycles[part]
        sums = self.charge_sums[part]
        high = bisect_right(cycles, last)
        low = bisect_right(cycles, first - 1)
        return (sums[high - 1] if high else 0) - (sums[low - 1] if low else 0)

    def act_count(self, part, first, last):
        cycles = self.acts[part]
        return bisect_right(cycles, last) - bisect_right(cycles, first - 1)

    def shares(self, first, last, parts=range(NUM_PART)):
        usage = {part: self.usage(part, first, last) for part in parts}
        total = sum(usage.values())
        return {part: usage[part] / total for part in parts}, usage

    # CHECKS AFTER A RUN

    def check_pulses(self, first_expected=True):
        window = self.acct.window_len
        assert self.pulses, "no window-end pulse"
        if first_expected:
            first = self.pulses[0] + 1 - self.init_cycle
            assert window - 2 <= first <= window + 2, f"first window-end pulse {first} cycles after init, " \
                f"expected {window}"
        gaps = [second - first for first, second in zip(self.pulses, self.pulses[1:])]
        assert all(gap == window for gap in gaps), f"window-end pulses {gaps[:8]} apart, expected {window}"

    def check_capped(self, part):
        """Capped only at or past the ceiling, and within OUTPUT_LATENCY of reaching it. Returns the latencies."""
        cfg = self.parts[part]
        if cfg.ceil_pct >= 100:
            assert not any((sample.capped >> part) & 1 for sample in self.samples), f"partition {part} capped " \
                f"with CEIL_PCT {cfg.ceil_pct}"
            return []
        limit = cfg.ceil_pct * SLOTS * self.acct.window_len / 100
        return self._check_limit(part, "capped", lambda sample: (sample.capped >> part) & 1,
                                 lambda first, last: self.usage(part, first, last), limit,
                                 self.window_start)

    def act_window_start(self, cycle):
        first = self.init_cycle + 1
        return first + (cycle - first) // self.acct.act_window * self.acct.act_window

    def check_act_limited(self, part):
        limit = self.parts[part].act_limit
        return self._check_limit(part, "act_limited", lambda sample: (sample.act_limited >> part) & 1,
                                 lambda first, last: self.act_count(part, first, last), limit,
                                 self.act_window_start)

    def _check_limit(self, part, name, flag, amount, limit, start_of):
        latencies = []
        reached = None
        for sample in self.samples:
            cycle = sample.cycle
            if cycle <= self.init_cycle:
                continue
            # Samples of cycle n show the state after the charges counted up to cycle n, whose window starts are
            # a cycle later than the design's own boundary.
            start = start_of(cycle + 1)
            if cycle < start + BOUNDARY_SLACK:
                reached = None
                continue
            generous = amount(start - BOUNDARY_SLACK, cycle)
            strict = amount(start + BOUNDARY_SLACK, cycle - OUTPUT_LATENCY)
            if flag(sample):
                assert generous >= limit, f"cycle {cycle}: partition {part} {name} at {generous} of {limit} " \
                    f"in the window at {start}, last commands (cycle/lane/code/charged/scrub): " + " ".join(
                        f"{c}/{lane}/{i.cmd}/{int(i.charged)}/{int(i.scrub)}" for c, lane, i in self.issue_log
                        if i.part == part and max(start - 5, cycle - 60) <= c <= cycle)
                if reached is not None:
                    latencies.append(cycle - reached)
                    reached = None
            else:
                assert strict < limit, f"cycle {cycle}: partition {part} not {name} at {strict} of {limit}, " \
                    f"{OUTPUT_LATENCY} cycles earlier"
                if reached is None and amount(start, cycle) >= limit:
                    reached = cycle
        return latencies

    def check_urgent(self):
        """Urgent matches the floor rule wherever the rule held steady over the output latency."""
        checked = 0
        for sample in self.samples:
            cycle = sample.cycle
            if cycle <= self.init_cycle + OUTPUT_LATENCY:
                continue
            start = self.window_start(cycle + 1)
            if cycle - OUTPUT_LATENCY < start + BOUNDARY_SLACK:
                continue
            history = self.samples[cycle - OUTPUT_LATENCY - self.samples[0].cycle: cycle - self.samples[0].cycle + 1]
            for part in range(NUM_PART):
                rule = set()
                for past in history:
                    rule |= self._floor_rule(part, past)
                if len(rule) == 1:
                    checked += 1
                    expected = rule.pop()
                    assert bool((sample.urgent >> part) & 1) == expected, f"cycle {cycle}: partition {part} " \
                        f"urgent {(sample.urgent >> part) & 1}, floor rule gives {int(expected)} with usage " \
                        f"{self.usage(part, start, cycle)} after {cycle - start + 1} cycles of the window at {start}, " \
                        f"backlog {[int(past.backlogged[part]) for past in history]}" + self._urgent_trace(part, start, cycle)
        return checked

    def _floor_rule(self, part, past):
        """Values the floor rule can take in a sample's cycle.

        Usage and elapsed cycles may each be a cycle apart in the design's pipeline, and the window may start a
        cycle either side of the one after the pulse.
        """
        rule = set()
        start = self.window_start(past.cycle + 1)
        cfg = self.parts[part]
        limit = cfg.ceil_pct * SLOTS * self.acct.window_len / 100
        for first in (start - 1, start, start + 1):
            for usage_skew in (-1, 0, 1):
                usage = self.usage(part, first, past.cycle + usage_skew)
                capped = cfg.ceil_pct < 100 and usage >= limit
                acts = self.act_count(part, self.act_window_start(past.cycle), past.cycle + usage_skew)
                act_limited = acts >= cfg.act_limit
                for elapsed_skew in (-1, 0, 1):
                    elapsed = past.cycle + elapsed_skew - first + 1
                    rule.add(is_urgent(usage, elapsed, past.backlogged[part], cfg, capped, act_limited))
        return rule

    def _urgent_trace(self, part, start, cycle):
        """Last samples as cycle:urgent/backlogged/usage/entitlement, for a failure message."""
        rows = []
        first = max(start - 6, cycle - 40)
        for past in self.samples[first - self.samples[0].cycle: cycle + 1 - self.samples[0].cycle]:
            rows.append(f"{past.cycle}:{(past.urgent >> part) & 1}/{int(past.backlogged[part])}/"
                        f"{self.usage(part, start, past.cycle)}/{self.parts[part].floor_pct * 8 * (past.cycle - start + 1)}")
        return "\n" + " ".join(rows)

    def check_order_pairs(self):
        """Pairs of partitions of one urgency class come in the order of their virtual times.

        Virtual times follow the charges driven here, clamped to the smallest backlogged one. A pair is checked only
        when both partitions stayed backlogged and the model kept them in one order by a wide margin over the last
        ORDER_HISTORY cycles, so the design's pipeline and its older Vmin cannot change the outcome.
        """
        largest = max(COLUMN_COST, self.acct.act_cost, self.acct.pre_cost) * 3 * inv_weight(1)
        margin = ORDER_MARGIN_CYCLES * largest
        modulus = self.vt_model.modulus
        first_cycle = self.vt_history[0][0]
        checked = 0
        for sample in self.samples:
            index = sample.cycle - first_cycle
            if sample.cycle <= self.init_cycle + ORDER_HISTORY or index < ORDER_HISTORY:
                continue
            history = self.vt_history[index - ORDER_HISTORY: index + 1]
            steady = [part for part in range(NUM_PART) if all(backlogged[part] for _, _, backlogged in history)]
            position = {part: place for place, part in enumerate(sample.order)}
            for first in steady:
                for second in steady:
                    if first >= second or (sample.urgent >> first) & 1 != (sample.urgent >> second) & 1:
                        continue
                    gaps = [(vt[second] - vt[first]) % modulus for _, vt, _ in history]
                    gaps = [gap - modulus if gap >= modulus // 2 else gap for gap in gaps]
                    if all(gap > margin for gap in gaps):
                        earlier, later = first, second
                    elif all(gap < -margin for gap in gaps):
                        earlier, later = second, first
                    else:
                        continue
                    checked += 1
                    assert position[earlier] < position[later], f"cycle {sample.cycle}: partition {earlier} " \
                        f"has the smaller virtual time by at least {min(abs(gap) for gap in gaps)} but comes after " \
                        f"partition {later} in {sample.order}"
        return checked

    # CLOSED LOOP

    def first_eligible(self, sample, row_command=False):
        """First backlogged partition of the order that is neither capped nor, for a row command, ACT-limited."""
        for part in sample.order:
            if not self.backlog[part] or (sample.capped >> part) & 1:
                continue
            if row_command and (sample.act_limited >> part) & 1:
                continue
            return part
        return None

    async def closed_loop(self, cycles, misses=(), scrub_every=0):
        """Each cycle one RD for the first eligible partition; partitions in misses also pay an ACT and a PRE."""
        sample = self.samples[-1]
        for index in range(cycles):
            issues = {}
            part = self.first_eligible(sample)
            if part is not None:
                issues[0] = Issue(CMD_RD, part)
                if part in misses and not (sample.act_limited >> part) & 1:
                    issues[1] = Issue(CMD_ACT, part)
                    issues[2] = Issue(CMD_PRE, part)
            if scrub_every and index % scrub_every == 0:
                issues[0] = Issue(CMD_RD, 0, scrub=True)
                issues[2] = Issue(CMD_PRE, 0, charged=False)
            sample = await self.step(issues)
