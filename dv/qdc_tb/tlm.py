from collections import deque
from dataclasses import dataclass, field

LINE_BYTES = 64
LINE_MASK = (1 << (8 * LINE_BYTES)) - 1
STRB_ALL = (1 << LINE_BYTES) - 1

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}


class ModelMismatch(AssertionError):
    pass


def merge(old, data, strb):
    """Line bytes after a write of data under strb (bit j enables byte j)."""
    return bytes(data[j] if (strb >> j) & 1 else old[j] for j in range(LINE_BYTES))


@dataclass
class Line:
    versions: list = field(default_factory=lambda: [bytes(LINE_BYTES)])
    accepted: list = field(default_factory=list)  # accept cycle of the write making versions[k + 1]
    responded: list = field(default_factory=list)  # its B cycle, or None


@dataclass
class Write:
    number: int
    wid: int
    line: int
    resp: int
    cycle: int
    version: int = None  # index in the line's versions, None when no memory effect


@dataclass
class Read:
    number: int
    rid: int
    line: int
    cycle: int
    beats: int
    resp: set
    floor: int = 0
    beats_seen: int = 0
    data_checked: bool = True


class Tlm:
    """Memory contents per line with the interface's free-order outcomes, per-ID read order and B order."""

    def __init__(self, log=None):
        self.log = log
        self.lines = {}
        self.writes = deque()  # accepted, B outstanding, in acceptance order
        self.reads = {}  # rid -> deque of Read in AR order
        self.seen = {}  # (rid, line) -> lowest version a same-ID read returned
        self.write_count = 0
        self.read_count = 0
        self.completed_reads = 0
        self.completed_writes = 0
        self.read_latencies = []
        self.resp_counts = {}

    def line(self, line):
        if line not in self.lines:
            self.lines[line] = Line()
        return self.lines[line]

    def preload(self, line, data):
        """Contents of a line before any write, for lines planted in the device model."""
        state = self.line(line)
        if state.accepted:
            raise ModelMismatch(f"preload of line {line:#x} after writes")
        state.versions = [bytes(data)]

    # WRITES

    def write_accepted(self, cycle, wid, line, data, strb, resp):
        """AW and W handshake (last W beat for a multi-beat error write)."""
        write = Write(self.write_count, wid, line, resp, cycle)
        self.write_count += 1
        if resp == RESP_OKAY and strb & STRB_ALL:
            state = self.line(line)
            state.versions.append(merge(state.versions[-1], data, strb))
            state.accepted.append(cycle)
            state.responded.append(None)
            write.version = len(state.versions) - 1
        self.writes.append(write)
        return write

    def write_response(self, cycle, bid, bresp):
        if not self.writes:
            raise ModelMismatch(f"B id {bid:#x} in cycle {cycle} with no write outstanding")
        write = self.writes.popleft()
        if bid != write.wid:
            raise ModelMismatch(
                f"B id {bid:#x} in cycle {cycle}, expected id {write.wid:#x} of write {write.number} "
                "(acceptance order)"
            )
        if bresp != write.resp:
            raise ModelMismatch(
                f"B of write {write.number} id {bid:#x} line {write.line:#x}: {RESP_NAMES[bresp]}, "
                f"expected {RESP_NAMES[write.resp]}"
            )
        if write.version is not None:
            self.lines[write.line].responded[write.version - 1] = cycle
        self.completed_writes += 1
        return write

    # READS

    def read_issued(self, cycle, rid, line, beats=1, resp=None):
        """AR handshake. resp is the set of allowed responses, OKAY by default."""
        read = Read(self.read_count, rid, line, cycle, beats, set(resp) if resp else {RESP_OKAY})
        self.read_count += 1
        state = self.line(line)
        for index, b_cycle in enumerate(state.responded):
            if b_cycle is not None and b_cycle < cycle:
                read.floor = max(read.floor, index + 1)
        self.reads.setdefault(rid, deque()).append(read)
        return read

    def allowed(self, read, cycle):
        state = self.line(read.line)
        ceiling = sum(1 for accept in state.accepted if accept <= cycle)
        return read.floor, ceiling

    def read_beat(self, cycle, rid, data, rresp, rlast):
        queue = self.reads.get(rid)
        if not queue:
            raise ModelMismatch(f"R id {rid:#x} in cycle {cycle} with no read outstanding")
        read = queue[0]
        read.beats_seen += 1
        last_expected = read.beats_seen == read.beats
        if bool(rlast) != last_expected:
            raise ModelMismatch(
                f"R id {rid:#x} read {read.number} beat {read.beats_seen} of {read.beats}: RLAST {rlast}"
            )
        if rresp not in read.resp:
            raise ModelMismatch(
                f"R id {rid:#x} read {read.number} line {read.line:#x} AR cycle {read.cycle}: "
                f"{RESP_NAMES[rresp]}, allowed {sorted(RESP_NAMES[r] for r in read.resp)}"
            )
        self.resp_counts[rresp] = self.resp_counts.get(rresp, 0) + 1
        if rresp == RESP_OKAY and read.beats == 1:
            self._check_data(read, cycle, data)
        if last_expected:
            queue.popleft()
            self.completed_reads += 1
            self.read_latencies.append(cycle - read.cycle)
        return read

    def _check_data(self, read, cycle, data):
        floor, ceiling = self.allowed(read, cycle)
        versions = self.lines[read.line].versions
        matches = [k for k in range(floor, ceiling + 1) if versions[k] == data]
        key = (read.rid, read.line)
        previous = self.seen.get(key, 0)
        if not matches:
            expected = versions[ceiling]
            diff = [j for j in range(LINE_BYTES) if expected[j] != data[j]]
            raise ModelMismatch(
                f"R id {read.rid:#x} read {read.number} line {read.line:#x} AR cycle {read.cycle} R cycle {cycle}: "
                f"data matches no allowed version {floor}..{ceiling} of {len(versions) - 1}; "
                f"bytes {diff[:16]} differ from the newest (got {data[:16].hex()}.., "
                f"newest {expected[:16].hex()}.., oldest allowed {versions[floor][:16].hex()}..)"
            )
        if max(matches) < previous:
            raise ModelMismatch(
                f"R id {read.rid:#x} read {read.number} line {read.line:#x}: version {max(matches)} is older "
                f"than version {previous} returned to an earlier read of the same ID"
            )
        self.seen[key] = max(previous, min(k for k in matches if k >= previous))

    # END OF TEST

    def outstanding(self):
        return len(self.writes) + sum(len(queue) for queue in self.reads.values())

    def check_drained(self):
        if self.writes:
            raise ModelMismatch(f"{len(self.writes)} writes without B, first {self.writes[0]}")
        for rid, queue in self.reads.items():
            if queue:
                raise ModelMismatch(f"{len(queue)} reads of id {rid:#x} without R, first {queue[0]}")

    def newest(self, line):
        return self.line(line).versions[-1]
