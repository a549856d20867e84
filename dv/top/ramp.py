import sys

import toplib as t
from lbf_model import ramp

CTRL_TEST_PATTERN = 1 << 3
IRQ_RAMP_FAIL = 1 << 7
RAMP_FAIL = 0x300
RAMP_ERRORS = 0x400
ENABLE_SLACK = 4  # periods an APB write may take to reach the checker


class Plan:
    """Ramp, faults and enable writes of one run, with the expected checker state."""

    def __init__(self, s, channels, start, first):
        self.s = s
        self.channels = channels
        self.start = start
        self.first = first
        self.faults = [ramp.LaneFaults() for _ in range(channels)]
        self.enables = []  # (period of the write, enable)
        self.gaps = set()
        self.resets = set()
        self.read_periods = 2 * (channels + 4)  # a read takes four cycles
        s.reg_write(t.IRQ_ENABLE, IRQ_RAMP_FAIL)
        s(f"ramp {start:03x} {first}")

    # Faults are scheduled at the start, so every one of them is in the future.
    def stuck(self, lane, bit, value, first, last):
        self.faults[lane].stuck.append((bit, value, first, last))
        self.s(f"ramp_stuck {lane} {bit} {value} {first} {last}")

    def event(self, kind, lane, period):
        getattr(self.faults[lane], kind.removeprefix("ramp_")).add(period)
        self.s(f"{kind} {lane} {period}")

    def gap(self, period):
        self.gaps.add(period)
        self.s(f"strobe_gap {period}")

    def enable(self, period, value):
        self.s(f"wait_until {period}")
        self.s.reg_write(t.CTRL, CTRL_TEST_PATTERN if value else 0)
        self.enables.append((period, value))

    def enabled(self, period, slack):
        state = False
        for write, value in self.enables:
            if period >= write + slack:
                state = value
        return state

    def state(self, until, slack):
        periods = range(self.first, until)
        enabled = [self.enabled(p, slack) for p in periods]
        resets = {r - self.first for r in self.resets}
        return [ramp.check(ramp.lane_codes(self.start, c, self.first, until - self.first,
                                           self.faults[c], self.gaps), enabled, resets)
                for c in range(self.channels)]

    def expect(self, until):
        """Count and fail bit of every lane, read from period until on.

        A write reaches the checker up to ENABLE_SLACK periods after its period, and the
        reads take read_periods. The state must be the same for every delay and over the
        whole read, or the case is badly placed.
        """
        results = [self.state(end, slack) for slack in range(ENABLE_SLACK + 1)
                   for end in (until, until + self.read_periods)]
        if any(r != results[0] for r in results):
            sys.exit(f"case error: checker state from {until} is not stable")
        return results[0]

    def read(self, until):
        """Reads of every fail word and error count against the expected state."""
        state = self.expect(until)
        self.s(f"wait_until {until}")
        for word in range((self.channels + 31) // 32):
            lanes = range(32 * word, min(self.channels, 32 * word + 32))
            bits = sum(1 << (c - 32 * word) for c in lanes if state[c][1])
            self.s.reg_read(RAMP_FAIL + 4 * word, bits)
        for c in range(self.channels):
            self.s.reg_read(RAMP_ERRORS + 4 * c, state[c][0])
        return state


def lanes_report(state):
    failed = [f"lane {c}: {count}" for c, (count, fail) in enumerate(state) if fail]
    return ", ".join(failed) or "no lane failed"


# CASES
def clean(s, channels):
    """Every lane clean across the 4,095 to 0 wrap and a missing strobe."""
    plan = Plan(s, channels, 0xFC0, 20)
    plan.gap(150)
    plan.enable(40, True)
    state = plan.read(240)
    assert not any(fail for _, fail in state)
    s.reg_read(t.CTRL, CTRL_TEST_PATTERN)
    s.reg_read(t.IRQ_RAW, 0, IRQ_RAMP_FAIL)
    return [f"all {channels} lanes clean"]


def faults(s, channels):
    """A stuck bit, a skipped sample and a repeated sample, each on its own lane."""
    plan = Plan(s, channels, 0x0A0, 20)
    lanes = dict(stuck=5, stuck_low=31, skip=70 % channels, repeat=channels - 1)
    plan.stuck(lanes["stuck"], 2, 1, 100, 139)
    plan.stuck(lanes["stuck_low"], 0, 0, 100, 109)
    plan.event("ramp_skip", lanes["skip"], 120)
    plan.event("ramp_repeat", lanes["repeat"], 130)
    plan.enable(40, True)
    s("wait_irq")
    state = plan.read(200)
    assert sorted(c for c, (_, fail) in enumerate(state) if fail) == sorted(lanes.values())
    s.reg_read(t.IRQ_RAW, IRQ_RAMP_FAIL, IRQ_RAMP_FAIL)
    s.reg_read(t.IRQ_STATUS, IRQ_RAMP_FAIL, IRQ_RAMP_FAIL)
    return [lanes_report(state)]


def enable(s, channels):
    """Enable, disable and enable again while the ramp runs."""
    plan = Plan(s, channels, 0x7F0, 20)
    plan.event("ramp_error", 3, 60)
    plan.event("ramp_skip", 3, 160)
    plan.event("ramp_repeat", 9, 165)
    plan.stuck(9, 4, 1, 320, 340)
    report = []

    # Enabled in mid-stream, one wrong sample counts twice
    plan.enable(40, True)
    report.append("enabled: " + lanes_report(plan.read(80)))
    s.reg_read(t.IRQ_RAW, IRQ_RAMP_FAIL, IRQ_RAMP_FAIL)
    s.reg_write(t.IRQ_RAW, IRQ_RAMP_FAIL)

    # Faults while disabled are not counted, the counts and fail bits stay
    plan.enable(140, False)
    report.append("disabled: " + lanes_report(plan.read(180)))
    s.reg_read(t.IRQ_RAW, 0, IRQ_RAMP_FAIL)

    # Enabled again: cleared, no error at the restart, then a stuck bit
    plan.enable(240, True)
    state = plan.read(250)
    assert not any(fail for _, fail in state)
    report.append("enabled again: " + lanes_report(plan.read(360)))
    s.reg_read(t.IRQ_RAW, IRQ_RAMP_FAIL, IRQ_RAMP_FAIL)
    return report


def reset(s, channels):
    """Reset in mid-check, a read in the first cycle after it, then a clean restart."""
    plan = Plan(s, channels, 0x100, 20)
    plan.event("ramp_skip", 12, 60)
    plan.stuck(12, 7, 1, 150, 320)
    plan.event("ramp_repeat", 12, 430)
    plan.event("ramp_error", 0, 440)
    plan.enable(40, True)
    report = ["before reset: " + lanes_report(plan.read(80))]

    # Reset while lane 12 keeps failing, the checker forgets everything
    s("wait_until 200")
    s("reset 20")
    plan.resets.add(200)
    s.reg_read(RAMP_ERRORS + 4 * 12, 0)
    s.reg_read(RAMP_FAIL, 0)
    s.reg_read(t.CTRL, 0)
    s.reg_read(t.IRQ_RAW, 0)
    plan.enables.append((200, False))  # CTRL returns to zero
    state = plan.read(240)
    assert not any(fail for _, fail in state)

    # Enabled again while the bit is still stuck, then clean, then two faults
    s.reg_write(t.IRQ_ENABLE, IRQ_RAMP_FAIL)
    plan.enable(310, True)
    report.append("after reset: " + lanes_report(plan.read(460)))
    s.reg_read(t.IRQ_RAW, IRQ_RAMP_FAIL, IRQ_RAMP_FAIL)
    return report


def saturation(s, channels):
    """The check enabled on idle lanes, which hold one code, until every count saturates."""
    enable, until = 20, 20 + ramp.COUNT_MAX + 200
    idle = [0x800] * (until - enable)
    count, fail = ramp.check(idle, [True] * len(idle))
    assert count == ramp.COUNT_MAX and fail
    s.reg_write(t.IRQ_ENABLE, IRQ_RAMP_FAIL)
    s(f"wait_until {enable}")
    s.reg_write(t.CTRL, CTRL_TEST_PATTERN)
    s("wait_irq")
    s(f"wait_until {until}")
    s.reg_read(RAMP_FAIL, (1 << channels) - 1)
    for c in range(channels):
        s.reg_read(RAMP_ERRORS + 4 * c, count)
    return [f"every lane: {count}"]


def lines(s, channels, work):
    """The pattern from the ADC file while two lines run, with the check enabled and
    disabled in mid-line. The lines must match the model of the same codes."""
    first_code, length = 0x5A0, 3400
    skip = (5, 400)
    faults = [ramp.LaneFaults() for _ in range(channels)]
    faults[skip[0]].skip.add(skip[1])
    codes = [ramp.lane_codes(first_code, c, 0, length, faults[c]) for c in range(channels)]
    t.phantom.write_adc(work / "adc.txt", t.np.array(codes).T)
    bank = t.scan_bank(channels, num_lines=2, num_samples=512, decimation=1)
    fires = [(100, 0), (1500, 1)]
    bank.output_shift = t.fit_output_shift(bank, t.np.array(codes).T, fires)
    bank.write(work / "bank_a.txt")

    s.reg_write(t.IRQ_ENABLE, IRQ_RAMP_FAIL)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 80 2")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)
    enables = []

    def state(until):
        results = []
        for slack in range(ENABLE_SLACK + 1):
            for end in (until, until + 2 * (channels + 4)):
                enabled = [False] * end
                value = False
                for k in range(end):
                    for write, level in enables:
                        if k == write + slack:
                            value = level
                    enabled[k] = value
                results.append([ramp.check(codes[c][:end], enabled) for c in range(channels)])
        if any(r != results[0] for r in results):
            sys.exit(f"case error: checker state from {until} is not stable")
        return results[0]

    def read(until):
        result = state(until)
        s(f"wait_until {until}")
        s.reg_read(RAMP_FAIL, sum(1 << c for c in range(channels) if result[c][1]))
        for c in range(channels):
            s.reg_read(RAMP_ERRORS + 4 * c, result[c][0])
        return result

    def enable(period, level):
        s(f"wait_until {period}")
        s.reg_write(t.CTRL, CTRL_TEST_PATTERN if level else 0)
        enables.append((period, level))

    enable(300, True)
    report = ["line 0, enabled: " + lanes_report(read(500))]
    enable(700, False)
    report.append("line 0, disabled: " + lanes_report(read(1000)))
    enable(1700, True)
    report.append("line 1, enabled again: " + lanes_report(read(1800)))
    s("wait_packets 2")
    s.reg_read(t.IRQ_RAW, IRQ_RAMP_FAIL, IRQ_RAMP_FAIL)
    t.save_expect(work, num_channels=channels, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=1) for p, l in fires])
    return report


CASES = {
    "top_ramp_clean_128": (clean, 128),
    "top_ramp_faults_128": (faults, 128),
    "top_ramp_enable": (enable, 16),
    "top_ramp_reset": (reset, 16),
    "top_ramp_lines": (lines, 16),
    "top_ramp_saturation": (saturation, 16),
}


def prepare(work):
    case, channels = CASES[work.name]
    s = t.Script()
    report = case(s, channels, work) if case is lines else case(s, channels)
    s.write(work / "script.txt")
    (work / "expect.txt").write_text("\n".join(report) + "\n")


def check(work):
    print((work / "expect.txt").read_text(), end="")
    if not (work / "expect.json").exists():
        return 0
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
