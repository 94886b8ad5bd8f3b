import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import queue_bus as bus
from queue_model import FULL_MASK, QueueModel

FILL_LATENCY = 6  # RD event to decoder output, cycles
WDB_DELAY = 2  # WR event to the PHY's WDB read, cycles
PROGRESS_BOUND = 6  # cycles an eligible entry may wait for its export
NUM_PART = 16


def val(signal) -> int:
    return int(signal.value)


class Bench:
    """Drives the joined queues cycle by cycle and checks every output against the model.

    Inputs set before step() are seen by the design in the current cycle. The model takes the
    cycle's events in the design's order: issue events, fill merge, lookup, install, lock, WDB read.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = QueueModel()
        self.cycle = 0
        self.by_idx = {}  # write-queue index -> model entry
        self.credit = bus.WQ_DEPTH - 1
        self.pending_write = None
        self.reads_now = []
        self.pick_now = None
        self.issue_next = None
        self.drop_next = False
        self.dec_queue = []  # (cycle, entry, ue)
        self.dec_now = None
        self.fill_merge_next = None
        self.wdb_queue = []  # (cycle, entry)
        self.wdb_now = None
        self.expect_enc = None
        self.expect_lookup = None
        self.picked_at = {}
        self.eligible_since = {}
        self.fill_rq_idx = {}  # model entry id -> read-queue index of its fill
        self.fill_ue = {}  # model entry id -> UE flag for its fill
        self.auto_fill = True
        self.auto_wdb = True
        self.fwd_ready = 1
        self.releases = {"merge": 0, "free": 0}
        self.poisoned_fills = 0
        self.expected_poisoned_fills = 0
        self.ready_glitches = 0  # cycles where ready changed with this cycle's inputs
        self.installs_by_part = [0] * NUM_PART
        self.releases_by_part = [0] * NUM_PART
        # fatal PHY error: the model stops at the error, later reads and writes are checked by count
        self.fatal = False
        self.fatal_cycle = None
        self.fatal_forwards = set()  # reads looked up after the error that must be forwarded
        self.fatal_completions = set()  # reads looked up after the error that the read queue completes
        self.fatal_done_at = {}  # read index -> cycle its completion was seen after the error
        self.fill_req_before_fatal = None
        # capped or ACT-limited partitions, whose fills and WRs the scheduler leaves alone
        self.held_parts = set()
        self.held_since = {}
        self.released_at = {}
        self.withdrawals = 0
        self.held_by_act_limit = False
        self.stats = {"WR": 0, "RD": 0, "fill": 0, "forward": 0, "late hit": 0}
        self.log = []

    # SETUP
    async def start(self):
        dut = self.dut
        cocotb_clock = Clock(dut.clk_i, 10, unit="ns")
        cocotb_clock.start()
        dut.rst_ni.value = 0
        dut.phy_fatal_i.value = 0
        dut.part_capped_i.value = 0
        dut.part_act_limited_i.value = 0
        dut.fe_rq_install_i.value = 0
        dut.fe_wq_install_i.value = 0
        dut.scrub_wq_valid_i.value = 0
        dut.scrub_wq_addr_i.value = 0
        dut.sched_col_pick_i.value = 0
        dut.tc_issue_i.value = 0
        dut.tc_bank_state_i.value = 0
        dut.dec_out_i.value = 0
        dut.phy_wq_wdb_rd_i.value = 0
        dut.rb_wq_fwd_ready_i.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    # STIMULUS FOR THE CURRENT CYCLE
    def read(self, idx: int, line: int, part: int = 0):
        assert idx < bus.RQ_HOST
        self.reads_now.append((idx, line, part))

    def write(self, line: int, strb: int, data: int, part: int = 0):
        assert self.pending_write is None, "install stage already holds a write"
        assert self.credit > 0, "no free write entry for the front end"
        self.credit -= 1
        self.pending_write = (line, strb, data, part)

    def entry_of(self, line: int):
        """Newest live entry of the line, or None."""
        entries = [e for e in self.model.entries if e.line == line and e.state != "free"]
        return entries[-1] if entries else None

    def pick_write(self, entry, drop: bool = False):
        assert entry.idx is not None, "entry not yet named by the design"
        self.pick_now = ("write", entry)
        self.drop_next = drop

    def pick_read(self, idx: int, drop: bool = False):
        self.pick_now = ("read", idx)
        self.drop_next = drop

    def pick_fill(self, entry, drop: bool = False):
        self.pick_now = ("fill", entry)
        self.drop_next = drop

    def hold_partitions(self, parts: set, act_limited: bool = False):
        """Partitions capped, or ACT-limited, from the next cycle on, until the next call."""
        for part in parts - self.held_parts:
            self.held_since[part] = self.cycle
        for part in self.held_parts - parts:
            self.released_at[part] = self.cycle
        self.held_parts = set(parts)
        self.held_by_act_limit = act_limited

    def held(self, entry) -> bool:
        # a read of another partition waiting on the entry lifts the hold from its fill
        return entry.part in self.held_parts and not getattr(entry, "foreign", False)

    def rq_offered(self, idx: int) -> bool:
        return bool(val(self.dut.rq_sched_valid_o) >> idx & 1)

    def raise_fatal(self):
        """The PHY reports a fatal error from the current cycle on."""
        self.fatal = True

    # ONE CYCLE
    async def step(self, count: int = 1):
        for _ in range(count):
            await self._cycle()

    async def _cycle(self):
        dut = self.dut
        model = self.model
        cycle = self.cycle
        self._auto_actions()
        if self.fatal and self.fatal_cycle is None:
            self.fatal_cycle = cycle
        dut.phy_fatal_i.value = int(self.fatal)
        held_mask = sum(1 << part for part in self.held_parts)
        dut.part_capped_i.value = 0 if self.held_by_act_limit else held_mask
        dut.part_act_limited_i.value = held_mask if self.held_by_act_limit else 0

        # issue events of last cycle's pick
        issue = 0
        if self.issue_next is not None and not self.drop_next:
            kind, target = self.issue_next
            issue = self._issue_word(kind, target)
            self.stats["WR" if kind == "write" else "RD" if kind == "read" else "fill"] += 1
            if kind == "write":
                model.wr_issued(target)
                if self.auto_wdb:
                    self.wdb_queue.append((cycle + WDB_DELAY, target))
            elif kind == "read":
                model.rd_issued(target, cycle)
            else:
                self.dec_queue.append((cycle + FILL_LATENCY, target, self.fill_ue.pop(id(target), False)))
                self.fill_data_at_rd = getattr(self, "fill_data_at_rd", {})
                self.fill_data_at_rd[id(target)] = model.fill_line(target.line)
        dut.tc_issue_i.value = issue
        self.issue_next = None
        self.drop_next_used = self.drop_next

        # fill merge of last cycle's decoder output
        if self.fill_merge_next is not None:
            entry, data, ue = self.fill_merge_next
            if ue and entry.mask != FULL_MASK and not self.fatal:
                self.expected_poisoned_fills += 1
            model.fill_merged(cycle, entry, data, ue)
            self.fill_merge_next = None

        # decoder output this cycle
        dec = 0
        ready = [item for item in self.dec_queue if item[0] <= cycle]
        if ready:
            item = ready[0]
            self.dec_queue.remove(item)
            _, entry, ue = item
            data, poisoned = self.fill_data_at_rd.pop(id(entry))
            # a burst due after the error comes out of the PHY's drain as uncorrectable
            ue = ue or poisoned or self.fatal
            dec = bus.pack("dec_out", valid=1, tag=bus.tag(bus.RTAG_FILL, entry.idx), ue=int(ue),
                           data=data)
            self.fill_merge_next = (entry, data, ue)
            self.log.append((cycle, "dec_out", entry.idx, ue))
        dut.dec_out_i.value = dec

        # lookups
        rd_install = 0
        self.expect_lookup = None
        assert len(self.reads_now) <= 1, "one read install per cycle"
        for idx, line, part in self.reads_now:
            forwarded = None if self.fatal else model.lookup(cycle, idx, line)
            if forwarded and model.reads[idx].entry.part != part:
                model.reads[idx].entry.foreign = True
            self.log.append((cycle, "lookup", idx, hex(line), forwarded))
            rd_install = bus.pack("rd_install", valid=1, idx=idx, part=part, addr=line)
            self.expect_lookup = (idx, forwarded)
        self.reads_now = []
        dut.fe_rq_install_i.value = rd_install

        # install word, registered pick and WDB read of this cycle
        wr_install = 0
        if self.pending_write is not None:
            line, strb, data, part = self.pending_write
            wr_install = bus.pack("wr_install", valid=1, part=part, addr=line, strb=strb, data=data)
        dut.fe_wq_install_i.value = wr_install

        pick = 0
        picked = self.pick_now
        if picked is not None:
            pick = self._pick_word(*picked)
            self.pick_now = None
        dut.sched_col_pick_i.value = pick

        wdb = 0
        wdb_entry = None
        self.expect_enc = None
        due = [item for item in self.wdb_queue if item[0] <= cycle]
        if due:
            self.wdb_queue.remove(due[0])
            wdb_entry = due[0][1]
            wdb = bus.pack("wdb_rd", valid=1, idx=wdb_entry.idx)
        dut.phy_wq_wdb_rd_i.value = wdb
        dut.rb_wq_fwd_ready_i.value = self.fwd_ready

        # the install happens if ready is high once this cycle's inputs have settled
        ready_early = val(dut.wq_fe_install_ready_o)
        await Timer(1, unit="ns")
        ready = val(dut.wq_fe_install_ready_o)
        if ready != ready_early:
            self.ready_glitches += 1
            self.log.append((cycle, "ready changed", ready_early, ready, "dec_out" if dec else "",
                             "install" if wr_install else ""))
        installed = None
        if self.pending_write is not None:
            line, strb, data, part = self.pending_write
            if ready:
                installed = True if self.fatal else model.install(cycle, line, part, strb, data)
                self.installs_by_part[part] += 1
                self.pending_write = None
            self.log.append((cycle, "write", hex(line), hex(strb), installed is not None))

        # lock in the S2 cycle, after a same-cycle install merged
        assert picked is None or not self.fatal, "no pick is issued after a fatal PHY error"
        if picked is not None:
            kind, target = picked
            if kind == "write":
                model.lock(target)
            self.picked_at[self._key(kind, target)] = cycle
            self.issue_next = (kind, target)
            self.log.append((cycle, "pick", kind, target if isinstance(target, int) else target.idx,
                             self.drop_next))

        if wdb_entry is not None:
            self.expect_enc = model.wdb_read(wdb_entry, cycle)
            self.log.append((cycle, "wdb", wdb_entry.idx, wdb_entry.state))

        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self._observe(installed)

    # OUTPUT CHECKS (registered outputs of the cycle just ended)
    def _observe(self, installed):
        dut = self.dut
        model = self.model
        cycle = self.cycle

        lookup = bus.unpack("wq_lookup", val(dut.wq_rq_lookup_o))
        if self.expect_lookup is not None and self.expect_lookup[1] is None:
            idx = self.expect_lookup[0]
            assert lookup["valid"] and lookup["idx"] == idx, f"cycle {cycle}: no lookup result for read {idx}"
            (self.fatal_forwards if lookup["forwarded"] else self.fatal_completions).add(idx)
        elif self.expect_lookup is not None:
            idx, forwarded = self.expect_lookup
            assert lookup["valid"] and lookup["idx"] == idx, f"cycle {cycle}: no lookup result for read {idx}"
            if lookup["forwarded"] and not forwarded and model.late_hit(cycle - 1, idx):
                forwarded = True
                self.stats["late hit"] += 1
            assert lookup["forwarded"] == int(forwarded), \
                f"cycle {cycle}: read {idx} forwarded={lookup['forwarded']}, model {int(forwarded)}; " \
                f"entries {self.describe()}; freed {[(e.idx, hex(e.line), e.newest, e.freed_at) for e in model.entries if e.state == 'free'][-4:]}"
        else:
            assert not lookup["valid"], f"cycle {cycle}: lookup result without a read"

        enc = bus.unpack("wr_data", val(dut.wq_enc_data_o))
        if self.expect_enc is not None:
            data, poison = self.expect_enc
            assert enc["valid"], f"cycle {cycle}: no write data after the WDB read"
            assert enc["data"] == data, f"cycle {cycle}: WR data {enc['data']:#x} expected {data:#x}"
            assert enc["poison"] == int(poison), f"cycle {cycle}: WR poison {enc['poison']}"
        else:
            assert not enc["valid"], f"cycle {cycle}: write data without a WDB read"

        fwd = bus.unpack("fwd", val(dut.wq_rb_fwd_o))
        if fwd["valid"] and self.fwd_ready:
            if self.fatal:
                self._fatal_forward(fwd["idx"], bool(fwd["err"]))
            else:
                model.forward(fwd["idx"], fwd["data"], bool(fwd["err"]), cycle)
            self.stats["forward"] += 1
            self.log.append((cycle, "fwd", fwd["idx"]))

        completion = bus.unpack("rd_cpl", val(dut.rq_rb_cpl_o))
        if completion["valid"]:
            assert self.fatal, f"cycle {cycle}: read queue completed read {completion['idx']} without an error"
            self._fatal_completion(completion["idx"])

        release = bus.unpack("wq_release", val(dut.wq_fe_release_o))
        for kind in ("merge", "free"):
            if release[kind + "_valid"]:
                part = release[kind + "_part"]
                self.releases_by_part[part] += 1
                assert self.releases_by_part[part] <= self.installs_by_part[part], \
                    f"cycle {cycle}: {kind} release of partition {part} without a write of its own"
        if self.fatal:
            self.credit += release["merge_valid"] + release["free_valid"]
            self._observe_fatal()
            return
        if release["merge_valid"]:
            self.log.append((cycle, "merge release", self.releases["merge"] + 1, model.releases_merge))
            self.releases["merge"] += 1
            self.credit += 1
        if release["free_valid"]:
            self.releases["free"] += 1
            self.credit += 1
        assert self.releases["merge"] <= model.releases_merge, f"cycle {cycle}: merge release without a merge"
        assert self.releases["free"] <= model.releases_free, f"cycle {cycle}: free release before the free"

        self.poisoned_fills += val(dut.wq_regs_poisoned_fill_o)
        assert self.poisoned_fills <= self.expected_poisoned_fills, f"cycle {cycle}: poisoned-fill pulse"

        # fill handshake names the entry
        request = bus.unpack("fill_req", val(dut.wq_rq_fill_req_o))
        self.fill_req_before_fatal = request if request["valid"] else None
        if request["valid"]:
            self._bind(request["wq_idx"], request["addr"])
            if val(dut.rq_wq_fill_ready_o):
                entry = self.by_idx[request["wq_idx"]]
                since = self.held_since.get(entry.part)
                assert not self.held(entry) or since >= cycle - 2, \
                    f"cycle {cycle}: fill of entry {entry.idx} took an index while partition {entry.part} is capped"
                model.fill_sent(entry)

        # a fill the read queue gives back was never issued, and its entry is held or filled
        withdrawal = bus.unpack("fill_abort", val(dut.rq_wq_fill_withdraw_o))
        if withdrawal["valid"]:
            entry = self.by_idx[withdrawal["wq_idx"]]
            released = self.released_at.get(entry.part)
            assert self.held(entry) or entry.mask == FULL_MASK or (released is not None and cycle - released <= 6), \
                f"cycle {cycle}: fill of entry {entry.idx} withdrawn while it could still be served"
            assert not any(item[1] is entry for item in self.dec_queue) \
                and id(entry) not in getattr(self, "fill_data_at_rd", {}), \
                f"cycle {cycle}: fill of entry {entry.idx} withdrawn after its RD"
            model.fill_withdrawn(entry)
            self.fill_rq_idx.pop(id(entry), None)
            self.withdrawals += 1
            self.log.append((cycle, "fill withdrawn", entry.idx))

        self._check_exports()

    def _check_exports(self):
        dut = self.dut
        cycle = self.cycle
        valid = val(dut.wq_sched_valid_o)
        lines = val(dut.wq_sched_line_o)
        line_w = 6 + 16 + 7
        for idx in range(bus.WQ_DEPTH):
            if not valid >> idx & 1:
                continue
            packed = lines >> (idx * line_w) & ((1 << line_w) - 1)
            bank, row, col = packed >> 23, packed >> 7 & 0xFFFF, packed & 0x7F
            line = bus.addr(rank=bank >> 5, bg=bank >> 2 & 7, ba=bank & 3, row=row, col=col)
            self._bind(idx, line)
            entry = self.by_idx[idx]
            assert entry.eligible(), \
                f"cycle {cycle}: entry {idx} offered for WR in state {entry.state}, fill {entry.fill}, " \
                f"pred {entry.pred is not None}, wait {sorted(entry.wait)}, complete {entry.complete()}"
        for entry in self.model.entries:
            key = id(entry)
            if entry.eligible() and entry.state == "merge":
                since = self.eligible_since.setdefault(key, cycle)
                offered = entry.idx is not None and valid >> entry.idx & 1
                if offered:
                    self.eligible_since[key] = cycle
                assert cycle - since <= PROGRESS_BOUND, f"cycle {cycle}: eligible entry never offered for WR"
            else:
                self.eligible_since.pop(key, None)

        rq_valid = val(dut.rq_sched_valid_o)
        rq_tags = val(dut.rq_sched_tag_o)
        for idx in range(bus.RQ_DEPTH):
            if not rq_valid >> idx & 1:
                continue
            tag = bus.unpack("rd_tag", rq_tags >> (8 * idx) & 0xFF)
            if tag["kind"] == bus.RTAG_HOST:
                read = self.model.reads.get(idx)
                assert read is not None and (read.pending or self._picked_recently("read", idx)), \
                    f"cycle {cycle}: host read {idx} offered for RD but it is not pending"
            else:
                entry = self.by_idx.get(tag["idx"])
                assert entry is not None and entry.fill == "out", \
                    f"cycle {cycle}: fill RD offered for write entry {tag['idx']} without an outstanding fill"
                self.fill_rq_idx[id(entry)] = idx

    # FATAL PHY ERROR
    def _observe_fatal(self):
        """After the error: no WR candidate, no new fill request, reads complete, entries come back."""
        dut = self.dut
        cycle = self.cycle
        self.poisoned_fills += val(dut.wq_regs_poisoned_fill_o)
        assert self.poisoned_fills <= self.expected_poisoned_fills, f"cycle {cycle}: poisoned-fill pulse after the error"
        assert val(dut.wq_sched_valid_o) == 0, f"cycle {cycle}: WR candidate after the fatal error"
        request = bus.unpack("fill_req", val(dut.wq_rq_fill_req_o))
        if request["valid"]:
            assert request == self.fill_req_before_fatal, f"cycle {cycle}: fill requested after the fatal error"
            if val(dut.rq_wq_fill_ready_o):
                self.model.fill_sent(self.by_idx[request["wq_idx"]])
                self.fill_req_before_fatal = None

    def _fatal_forward(self, idx: int, err: bool):
        # the error flag is taken when the forward reads the buffer, a cycle before it is seen
        if self.cycle - 1 >= self.fatal_cycle:
            assert err, f"cycle {self.cycle}: read {idx} forwarded without the error after the fatal error"
        read = self.model.reads.get(idx)
        if idx in self.fatal_forwards:
            self.fatal_forwards.remove(idx)
            self.fatal_done_at[idx] = self.cycle
        else:
            assert read is not None and read.entry is not None, f"cycle {self.cycle}: forward of read {idx}"
            read.entry.waiting_reads.remove(read)
            read.entry = None
            read.done_at = self.cycle

    def _fatal_completion(self, idx: int):
        read = self.model.reads.get(idx)
        if idx in self.fatal_completions:
            self.fatal_completions.remove(idx)
            self.fatal_done_at[idx] = self.cycle
        else:
            assert read is not None and read.pending, f"cycle {self.cycle}: completion of read {idx}"
            read.pending = False
            read.done_at = self.cycle

    def read_index_free(self, idx: int) -> bool:
        """A host index comes back only after the R handshake, well after the read left the queues."""
        if idx in self.fatal_forwards or idx in self.fatal_completions:
            return False
        read = self.model.reads.get(idx)
        done = [read.done_at] if read is not None else []
        if idx in self.fatal_done_at:
            done.append(self.fatal_done_at[idx])
        return all(at is not None and self.cycle - at > 8 for at in done)

    def fatal_reads_open(self) -> int:
        model_open = [r for r in self.model.reads.values() if r.entry is not None or r.pending]
        return len(model_open) + len(self.fatal_forwards) + len(self.fatal_completions)

    async def drain_fatal(self, limit: int = 400):
        """Run until every write entry came back and every read completed, without any issue."""
        for _ in range(limit):
            await self.step()
            if (self.pending_write is None and self.credit == bus.WQ_DEPTH - 1 and not self.reads_now
                    and self.fatal_reads_open() == 0 and not self.wdb_queue and not self.dec_queue
                    and self.fill_merge_next is None):
                break
        assert self.credit == bus.WQ_DEPTH - 1, f"{bus.WQ_DEPTH - 1 - self.credit} write entries never came back"
        assert self.fatal_reads_open() == 0, "reads never completed after the fatal error"
        await self.step(4)
        assert self.credit == bus.WQ_DEPTH - 1
        assert self.installs_by_part == self.releases_by_part, \
            f"releases by partition {self.releases_by_part}, writes {self.installs_by_part}"

    def _bind(self, idx: int, line: int):
        known = self.by_idx.get(idx)
        if known is not None and known.state != "free":
            assert known.line == line, f"entry {idx} changed line"
            return
        unbound = [e for e in self.model.entries if e.idx is None and e.line == line and e.state != "free"]
        assert unbound, f"cycle {self.cycle}: design names entry {idx} for line {line:#x} that the model lacks"
        unbound[0].idx = idx
        self.by_idx[idx] = unbound[0]

    def describe(self) -> str:
        return "; ".join(f"{e.idx}:{e.line:#x}:{e.state}:{'new' if e.newest else 'old'}:fill {e.fill}"
                         for e in self.model.entries if e.state != "free")

    # AUTOMATIC SCHEDULING OF FILLS
    def _auto_actions(self):
        if not self.auto_fill or self.pick_now is not None or self.issue_next is not None:
            return
        for entry in self.model.entries:
            rq_idx = self.fill_rq_idx.get(id(entry))
            if entry.fill == "out" and rq_idx is not None and not self.held(entry) \
                    and self.rq_offered(rq_idx) \
                    and not self._picked_recently("fill", entry) \
                    and not any(item[1] is entry for item in self.dec_queue) \
                    and not (self.fill_merge_next and self.fill_merge_next[0] is entry) \
                    and id(entry) not in getattr(self, "fill_data_at_rd", {}):
                self.pick_fill(entry)
                return

    def _picked_recently(self, kind, target) -> bool:
        at = self.picked_at.get(self._key(kind, target))
        return at is not None and self.cycle - at <= 2

    @staticmethod
    def _key(kind, target):
        return (kind, target if isinstance(target, int) else id(target))

    # PACKING
    def _line_fields(self, line: int) -> dict:
        fields = bus.unpack("dram_addr", line)
        return {"bank": bus.bank_of(line), "row": fields["row"], "col": fields["col"]}

    def _pick_word(self, kind, target) -> int:
        if kind == "write":
            return bus.pack("col_pick", valid=1, write=1, idx=target.idx, **self._line_fields(target.line))
        if kind == "read":
            read = self.model.reads[target]
            return bus.pack("col_pick", valid=1, idx=target, tag=bus.tag(bus.RTAG_HOST, target),
                            **self._line_fields(read.line))
        rq_idx = self.fill_rq_idx[id(target)]
        return bus.pack("col_pick", valid=1, idx=rq_idx, tag=bus.tag(bus.RTAG_FILL, target.idx),
                        **self._line_fields(target.line))

    def _issue_word(self, kind, target) -> int:
        if kind == "write":
            line, idx, cmd, tag = target.line, target.idx, bus.CMD_WR, 0
        elif kind == "read":
            line, idx, cmd, tag = self.model.reads[target].line, target, bus.CMD_RD, bus.tag(bus.RTAG_HOST, target)
        else:
            line, idx, cmd, tag = target.line, self.fill_rq_idx[id(target)], bus.CMD_RD, \
                bus.tag(bus.RTAG_FILL, target.idx)
        fields = bus.unpack("dram_addr", line)
        word = bus.pack("issue", valid=1, cmd=cmd, rank=fields["rank"], bg=fields["bg"], ba=fields["ba"],
                        row=fields["row"], col=fields["col"], write=int(kind == "write"), idx=idx, tag=tag)
        return word << (bus.LANE_COL * bus.width("issue"))

    # END OF TEST
    async def drain(self, limit: int = 200):
        """Issue every remaining fill, read and write until the queues are empty."""
        for _ in range(limit):
            if self.pick_now is None and self.issue_next is None:
                self._pick_any()
            await self.step()
            if self._empty():
                break
        assert self._empty(), "queues did not drain"
        await self.step(4)
        assert self.releases["merge"] == self.model.releases_merge, "merge releases missing"
        assert self.releases["free"] == self.model.releases_free, "free releases missing"
        assert self.poisoned_fills == self.expected_poisoned_fills, "poisoned-fill pulses missing"
        assert self.installs_by_part == self.releases_by_part, \
            f"releases by partition {self.releases_by_part}, writes {self.installs_by_part}"
        self.dut._log.info("issued %s, poisoned fills %d, ready changed within a cycle %d times",
                           self.stats, self.poisoned_fills, self.ready_glitches)

    def _empty(self) -> bool:
        return (all(e.state == "free" for e in self.model.entries)
                and all(r.entry is None and not r.pending for r in self.model.reads.values())
                and not self.wdb_queue and not self.dec_queue and self.pending_write is None)

    def _pick_any(self):
        if self.fatal:
            return
        valid = val(self.dut.rq_sched_valid_o)
        for read in self.model.reads.values():
            if read.pending and valid >> read.idx & 1 and not self._picked_recently("read", read.idx):
                self.pick_read(read.idx)
                return
        wq_valid = val(self.dut.wq_sched_valid_o)
        for entry in self.model.entries:
            if entry.idx is not None and wq_valid >> entry.idx & 1 and entry.state in ("merge", "lock") \
                    and not self.held(entry) and not self._picked_recently("write", entry):
                self.pick_write(entry)
                return
