#!/usr/bin/env python3
"""Checks a cascade unit trace against a cycle model written from the cascade section."""

import sys
from collections import deque

K_MAX = 32
CAS_LEAD = 2
FIFO_DEPTH = 64
RECORDS = 4
INDEX_MAX = (1 << 14) - 1
SUM_MIN, SUM_MAX = -(1 << 23), (1 << 23) - 1


def signed24(value):
    return value - (1 << 24) if value & (1 << 23) else value


def add_sat(a, b):
    total = signed24(a) + signed24(b)
    return min(max(total, SUM_MIN), SUM_MAX) & 0xFFFFFF


class Record:
    def __init__(self, slot, tag, samples, selftest):
        self.slot, self.tag, self.samples, self.selftest = slot, tag, samples, selftest
        self.started = self.ended = self.failed = False
        self.bound = self.cut = self.late = self.mismatch = False

    def open(self):
        return not (self.ended or self.failed or self.cut)


def read_trace(path):
    inputs = {}
    outputs = []
    in_reset = []
    last = 0
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            kind, cycle, values = fields[0], int(fields[1]), [int(v) for v in fields[2:]]
            last = max(last, cycle)
            if kind in ("OUT", "CAS", "ST", "EV"):
                outputs.append((cycle, kind, tuple(values)))
            elif kind == "CRS":
                in_reset.append((cycle, tuple(values)))
            else:
                inputs.setdefault(cycle, {})[kind] = values
    return inputs, outputs, in_reset, last


def model(inputs, last):
    expected = []
    k, enable = 0, 0
    rst = 0
    state = None
    slots = {}  # slot -> (line index, generation, selftest) of the last admission

    def fresh():
        return dict(records=[None] * RECORDS, adm=0, fifo=deque(), bind=None,
                    run=INDEX_MAX, in_reg=(0, 0, 0, 0, None), evals={})

    state = fresh()
    for cycle in range(last + 1):
        now = inputs.get(cycle, {})
        if "REG" in now:
            k, enable = now["REG"]
        rst = now["RST"][0] if "RST" in now else rst
        tick = cycle % 2 == 0
        if not rst:
            state = fresh()
            continue
        s = state
        records = s["records"]
        out = []

        # partner input register of the previous cycle
        in_valid, in_first, in_tick, in_tag, in_sum = s["in_reg"]
        in_valid = in_valid and enable
        line_start = in_valid and in_first
        if line_start:
            index = 0
        elif in_tick and s["run"] != INDEX_MAX:
            index = s["run"] + 1
        else:
            index = s["run"]

        def hit(r):
            return r is not None and not r.selftest and r.tag == in_tag

        bindable = [i for i, r in enumerate(records) if hit(r) and not r.bound and not r.started]
        stale = [i for i, r in enumerate(records) if hit(r) and r.bound]
        any_hit = any(hit(r) for r in records)
        waiting = [i for i, r in enumerate(records)
                   if r is not None and not r.selftest and not r.started and not r.bound]
        assert len(bindable) <= 1 and len(waiting) <= 1
        do_bind = line_start and bool(bindable)
        do_stale = line_start and not bindable and bool(stale)
        do_mismatch = line_start and not any_hit
        if line_start:
            in_rec = bindable[0] if bindable else 0
            in_bound = do_bind
        else:
            in_rec = s["bind"] if s["bind"] is not None else 0
            in_bound = in_valid and s["bind"] is not None
        wanted = (in_bound and records[in_rec] is not None and records[in_rec].open()
                  and index < records[in_rec].samples)
        full = len(s["fifo"]) >= FIFO_DEPTH
        push = wanted and not full
        cut = wanted and full

        # evaluation of our sample
        add = miss = late = False
        ev = s["evals"].pop(cycle, None)
        cur = None
        if ev is not None:
            slot, idx, first, last_flag, sums = ev
            cands = [i for i, r in enumerate(records)
                     if r is not None and not r.ended and r.slot == slot]
            assert len(cands) == 1, f"cycle {cycle}: no record for slot {slot}"
            cur = cands[0]
            rec = records[cur]
            partner_on = enable and not rec.selftest
            head = s["fifo"][0] if s["fifo"] else None
            match = head is not None and head[1] == cur and head[0] == idx
            if partner_on and not rec.failed:
                add = match
                miss = not match
                late = miss and not rec.mismatch and not rec.cut
            result = [add_sat(a, b) for a, b in zip(sums, head[2])] if add else list(sums)
            out.append((cycle + 1, "OUT", (slot, idx, first, last_flag, *result)))
        head = s["fifo"][0] if s["fifo"] else None
        dead = head is not None and (records[head[1]] is None or records[head[1]].ended
                                     or records[head[1]].failed)
        pop = enable and (add or dead)

        # state updates at the end of the cycle
        if line_start:
            s["bind"] = bindable[0] if do_bind else None
        if do_bind:
            records[bindable[0]].bound = True
        if do_mismatch:
            for i in waiting:
                records[i].mismatch = True
        if cut:
            records[in_rec].cut = True
            s["bind"] = None
        if ev is not None:
            rec = records[cur]
            if first:
                rec.started = True
            if last_flag:
                rec.ended = True
            if miss:
                rec.failed = True
            if late:
                rec.late = True
        if "ADM" in now:
            slot, line_index, generation, samples, selftest = now["ADM"]
            slots[slot] = (line_index, generation, selftest)
            adm = s["adm"]
            if not line_start and s["bind"] == adm:
                s["bind"] = None
            records[adm] = Record(slot, ((generation & 15) << 8) | line_index, samples,
                                  bool(selftest))
            s["adm"] = (adm + 1) % RECORDS
        if not enable:
            s["bind"] = None
            s["fifo"].clear()
        else:
            if pop:
                s["fifo"].popleft()
            if push:
                s["fifo"].append((index, in_rec, in_sum))
        s["run"] = index
        if ev is not None and last_flag:
            rec = records[cur]
            out.append((cycle + 1, "ST", (rec.slot, int(rec.late), int(rec.mismatch),
                                          int(rec.cut))))
        if late or do_mismatch or do_stale or cut:
            out.append((cycle + 1, "EV", (int(late), int(do_mismatch), int(do_stale),
                                          int(cut))))

        # inputs of this cycle seen at its end
        pin = now.get("PIN")
        if pin is not None:
            s["in_reg"] = (1 if enable else 0, pin[0], 1 if tick else 0, pin[1], pin[2:6])
        else:
            s["in_reg"] = (0, s["in_reg"][1], 1 if tick else 0, s["in_reg"][3], s["in_reg"][4])
        bf = now.get("BF")
        if bf is not None:
            slot, idx, first, last_flag = bf[:4]
            s["evals"][cycle + 2 * k + 3] = (slot, idx, first, last_flag, bf[4:8])
            line_index, generation, selftest = slots[slot]
            if not selftest:
                out.append((cycle + 1, "CAS", (first, ((generation & 15) << 8) | line_index,
                                               *bf[4:8])))
        expected += out

    # outputs in a cycle held in reset are not seen
    held = set(c for c, v in inputs.items() if "RST" in v and v["RST"][0] == 0)
    return [e for e in expected if e[0] not in held and e[0] <= last]


def main():
    inputs, outputs, in_reset, last = read_trace(sys.argv[1])
    expected = model(inputs, last)
    seen = sorted(outputs)
    want = sorted(expected)
    errors = 0

    # The cascade outputs are 0 in every cycle held in reset.
    for cycle, values in in_reset:
        if any(values):
            errors += 1
            if errors <= 20:
                print(f"cycle {cycle}: cascade outputs {values} in reset, expected all 0")
    if not in_reset:
        print("no cycle in reset was traced")
        return 1
    seen_set, want_set = set(seen), set(want)
    for item in want:
        if item not in seen_set:
            errors += 1
            if errors <= 20:
                print(f"missing  {item}")
    for item in seen:
        if item not in want_set:
            errors += 1
            if errors <= 40:
                print(f"extra    {item}")
    counts = {kind: sum(1 for o in want if o[1] == kind) for kind in ("OUT", "CAS", "ST", "EV")}
    events = [sum(o[2][i] for o in want if o[1] == "EV") for i in range(4)]
    flags = [sum(o[2][i] for o in want if o[1] == "ST") for i in (1, 2, 3)]
    print(f"outputs {counts}, events late/mismatch/stale/overflow {events}, "
          f"line flags late/mismatch/overflow {flags}")
    if errors:
        print(f"{errors} differences")
        return 1
    for kind, minimum in (("OUT", 1000), ("ST", 20)):
        if counts[kind] < minimum:
            print(f"too few {kind} outputs")
            return 1
    if min(events) == 0 or min(flags) == 0:
        print("a partner case was not exercised")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
