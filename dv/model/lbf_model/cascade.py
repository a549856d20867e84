from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .backend import saturate
from .frontend import SUM_W

NUM_BEAMS = 4
LINE_INDEX_W = 8
K_MAX = 32
CAS_LEAD = 2
FIFO_DEPTH = 64
RECORDS = 4  # our last admitted lines
INDEX_MAX = 16383
ADMIT_CYCLES = 8  # from the fire cycle to the admission of the line

# TRAILER STATUS BITS
STATUS_LATE = 1 << 2
STATUS_MISMATCH = 1 << 4
STATUS_OVERFLOW = 1 << 5

EVENTS = ("late", "mismatch", "stale", "overflow")


def tag(line, generation):
    return (line & 0xFF) | ((generation & 0xF) << LINE_INDEX_W)


def add(ours, partner):
    """Partner addition: both terms signed 24-bit, the sum clamped to 24 bits."""
    return saturate(np.asarray(ours, dtype=np.int64) + np.asarray(partner, dtype=np.int64),
                    SUM_W)


@dataclass
class PartnerSample:
    period: int  # period in which cas_valid_i is high
    first: bool
    tag: int
    sums: tuple  # four signed 24-bit values
    phase: int = 0  # cycle of the period, 0 for the tick and 1 for the second

    @property
    def cycle(self):
        return 2 * self.period + self.phase


@dataclass
class OurLine:
    tag: int
    fire: int  # fire period F
    latency: int  # L
    k: int  # cascade latency K while the line runs
    sums: np.ndarray  # [n, beam] our beam sums, sample n leaving the adder trees in F + L + n


@dataclass
class LineResult:
    sums: np.ndarray  # [n, beam] sums into the framer
    status: int = 0  # trailer bits 2, 4 and 5
    missing_from: int = None  # first sample with a zero partner contribution
    added: int = 0  # partner samples added


@dataclass
class _Record:
    line: OurLine
    result: LineResult
    admit: int  # cycle from which the record exists
    evaluate: int  # evaluation cycle of sample 0
    count: int
    bound: bool = False
    failed: bool = False
    cut: bool = False
    next_sample: int = 0

    def started(self, cycle):
        return cycle > self.evaluate

    def ended(self):
        return self.next_sample >= self.count

    def open(self):
        return not (self.ended() or self.failed or self.cut)


def run(ours, stream, enable=lambda cycle: True):
    """The cascade unit of the specification, cycle by cycle, for our lines in fire order
    and the partner samples at our inputs, with the enable bit as a function of the cycle.
    Returns a LineResult per line and the counter increments."""
    counts = dict.fromkeys(EVENTS, 0)
    records = []
    for line in ours:
        sums = np.array(line.sums, dtype=np.int64)
        result = LineResult(sums=sums.copy())
        records.append(_Record(line, result, 2 * line.fire + ADMIT_CYCLES,
                               2 * (line.fire + line.latency + line.k + 1) + 1, len(sums)))
    if not records:
        return [r.result for r in records], counts

    arrivals = {}
    for sample in stream:
        arrivals[sample.cycle] = sample
    partner = None  # bound record of the partner line in progress, or None to discard
    in_line = False  # a first has been seen
    first_cycle = 0
    fifo = deque()
    partner_sums = {id(r): np.zeros((r.count, NUM_BEAMS), dtype=np.int64) for r in records}

    begin = min([r.admit for r in records] + list(arrivals)) if arrivals else records[0].admit
    end = max(r.evaluate + 2 * r.count for r in records) + 4
    for cycle in range(begin, end):
        admitted = [r for r in records if r.admit <= cycle][-RECORDS:]
        full = len(fifo) >= FIFO_DEPTH
        head = fifo[0] if fifo else None
        writes = []
        cuts = []
        flagged = []

        # With the enable low nothing is registered, evaluated or flagged.
        if not enable(cycle):
            fifo.clear()
            in_line = False
            partner = None
            for record in records:
                if record.next_sample < record.count and cycle == (
                        record.evaluate + 2 * record.next_sample):
                    record.next_sample += 1
            continue

        # REGISTRATION of the sample that arrived in the previous cycle
        sample = arrivals.get(cycle - 1)
        if sample is not None:
            if sample.first:
                in_line = True
                first_cycle = sample.cycle
                partner = None
                same = [r for r in admitted if r.line.tag == sample.tag]
                waiting = [r for r in same if not r.started(cycle) and not r.bound]
                if waiting:
                    partner = waiting[0]
                    partner.bound = True
                elif any(r.bound for r in same):
                    counts["stale"] += 1
                elif same:
                    pass  # late partner of a line that has failed already
                else:
                    counts["mismatch"] += 1
                    unstarted = [r for r in admitted if not r.started(cycle) and not r.bound]
                    flagged += unstarted[:1]
            if in_line and partner is not None:
                ticks = (sample.cycle - first_cycle + (first_cycle & 1)) // 2
                index = min(ticks, INDEX_MAX)
                if partner.open() and index < partner.count:
                    if full:
                        cuts.append(partner)
                    else:
                        writes.append((partner, index, sample.sums))

        # EVALUATION or cleanup
        evaluated = [r for r in records
                     if r.next_sample < r.count and cycle == r.evaluate + 2 * r.next_sample]
        pops = 0
        for record in evaluated:
            n = record.next_sample
            if record.failed:
                pass
            elif head is not None and head[0] is record and head[1] == n:
                partner_sums[id(record)][n] = head[2]
                record.result.added += 1
                pops = 1
            else:
                record.failed = True
                record.result.missing_from = n
                if not record.result.status & (STATUS_MISMATCH | STATUS_OVERFLOW):
                    record.result.status |= STATUS_LATE
                    counts["late"] += 1
            record.next_sample += 1
        if not evaluated and head is not None and (head[0].ended() or head[0].failed):
            pops = 1

        # END OF CYCLE
        for _ in range(pops):
            fifo.popleft()
        for record in flagged:
            record.result.status |= STATUS_MISMATCH
        for record in cuts:
            record.cut = True
            record.result.status |= STATUS_OVERFLOW
            counts["overflow"] += 1
        fifo.extend(writes)

    for record in records:
        record.result.sums = add(record.result.sums, partner_sums[id(record)])
    return [r.result for r in records], counts


# FILES
def write_stream(path, stream, start):
    """Partner samples as the cascade model's file, one line per period from start."""
    by_period = {s.period: s for s in stream}
    if len(by_period) != len(stream):
        raise ValueError("two partner samples in one period")
    last = max(by_period) if by_period else start - 1
    with open(path, "w") as out:
        for period in range(start, last + 1):
            sample = by_period.get(period)
            if sample is None:
                out.write("-\n")
                continue
            words = " ".join(f"{int(v) & 0xFFFFFF:06x}" for v in sample.sums)
            out.write(f"{int(sample.first)} {sample.tag:03x} {words}\n")


def line_stream(line_tag, sums, start, gaps=(), stop=None, phase=0):
    """One partner line from period start. gaps holds (n, periods): that many periods
    without a sample before sample n, so the later samples keep their period index and
    n is never sent. The line stops before sample stop."""
    stream = []
    skipped = dict(gaps)
    period = start
    for n, row in enumerate(sums):
        if stop is not None and n >= stop:
            break
        period = start + n
        if any(m <= n < m + g for m, g in skipped.items()):
            continue
        stream.append(PartnerSample(period, n == 0, line_tag, tuple(int(v) for v in row),
                                    phase))
    return stream


def read_output(path):
    """Cascade output recorded by the testbench after its last reset, as
    (period, phase, first, tag, sums)."""
    rows = []
    with open(path) as source:
        for text in source:
            fields = text.split()
            if fields[:2] == ["#", "reset"]:
                rows = []
            if len(fields) != 8:
                continue
            sums = [int(v, 16) for v in fields[4:]]
            sums = [v - (1 << SUM_W) if v >> (SUM_W - 1) else v for v in sums]
            rows.append((int(fields[0]), int(fields[1]), bool(int(fields[2])),
                         int(fields[3], 16), sums))
    return rows
