import numpy as np

import front
import toplib as t
from lbf_model import cascade

CHANNELS = 128
WORDS = CHANNELS // 32
DEAD_MASK = 0x080
MASKED_TAPS = 0x03C
UNMAPPED = DEAD_MASK + 4 * WORDS  # first word past the last lane

# Lines 1 to 4 of a five-line scan at F# 1 are centred near lanes 32, 64, 96 and 127, so
# each one spans a word boundary or the top of word 3.
SLOPE_F1 = 1 << 13
PRI = 1400
FIRST_FIRES = [(100 + PRI * k, 1 + k) for k in range(4)]
FREEZE_PERIOD = 5700  # past the last packet of the first lines
SECOND_FIRES = [(6300 + PRI * k, 1 + k) for k in range(4)]
PERIODS = 12000


def lanes(*numbers):
    return sum(1 << n for n in numbers)


# Word 1 whole, scattered lanes of words 2 and 3 inside the apertures, and lane 25
FIRST_MASK = lanes(25, *range(32, 64), 66, 70, 85, 90, 94, 97, 101, 106, 117, 122, 127)


def word(mask, number):
    return (mask >> (32 * number)) & 0xFFFFFFFF


def byte_mask(strobe):
    return sum(0xFF << (8 * i) for i in range(4) if strobe >> i & 1)


class Registers:
    """DEAD_MASK writes with the value every word must hold after each of them."""

    def __init__(self, script):
        self.script = script
        self.held = [0] * WORDS

    @property
    def mask(self):
        return sum(value << (32 * i) for i, value in enumerate(self.held))

    def read_all(self):
        for i, value in enumerate(self.held):
            self.script.reg_read(DEAD_MASK + 4 * i, value)

    def write(self, number, value, strobe=0xF):
        self.script(f"apb_write {DEAD_MASK + 4 * number:05x} {value:08x} {strobe:x}")
        kept = self.held[number] & ~byte_mask(strobe)
        self.held[number] = kept | (value & byte_mask(strobe))
        self.read_all()


def register_writes(regs):
    """Full and partial writes to every word, ending on FIRST_MASK."""
    s = regs.script
    regs.read_all()
    regs.write(1, 0xA5A55A5A)
    regs.write(2, 0x12345678)
    regs.write(3, 0x80000001)
    regs.write(0, 0x0F0F00FF)

    # Halves of a word over an earlier value
    regs.write(1, 0xFFFFFFFF, 0x5)
    regs.write(1, 0x00000000, 0xA)
    regs.write(2, 0xFFFFFFFF, 0xA)
    regs.write(2, 0x00000000, 0x5)
    regs.write(0, 0xFFFFFFFF, 0xC)

    # One byte at a time, and no byte
    for strobe in (0x1, 0x2, 0x4, 0x8):
        regs.write(3, 0x7E3C5A96, strobe)
    regs.write(3, 0xFFFFFFFF, 0x0)
    regs.write(0, 0x00000000, 0x3)

    # Past the last lane
    s(f"apb_expect_error {UNMAPPED:05x} ffffffff f")
    regs.read_all()

    regs.write(1, 0xFFFFFFFF, 0x5)
    regs.write(1, 0xFFFFFFFF, 0xA)
    regs.write(2, word(FIRST_MASK, 2), 0x3)
    regs.write(2, word(FIRST_MASK, 2), 0xC)
    regs.write(3, word(FIRST_MASK, 3), 0x9)
    regs.write(3, word(FIRST_MASK, 3), 0x6)
    regs.write(0, word(FIRST_MASK, 0))
    assert regs.mask == FIRST_MASK


def frozen_writes(regs):
    """Byte writes to words 0 to 3 while frozen, each changing lanes that a line uses."""
    regs.write(1, 0x00000000, 0x5)  # lanes 32 to 39 and 48 to 55 back
    regs.write(2, 0x41000200, 0xA)  # lanes 73 and 88 dead, 90 back
    regs.write(3, 0x08400000, 0xC)  # lanes 118 and 123 dead, 117, 122 and 127 back
    regs.write(0, 0x00000000, 0x8)  # lane 25 back


def line_bank():
    bank = t.scan_bank(CHANNELS, num_lines=5, num_samples=256, decimation=1,
                       aperture_slope=SLOPE_F1)
    for _, line in FIRST_FIRES:
        low, high = t.frontend.latency_bounds(bank, line, CHANNELS)
        assert low <= bank.entry(line)["latency"] <= high
    return bank


def prepare(work):
    bank = line_bank()
    codes = t.random_adc(PERIODS, CHANNELS, seed=67, spread=1000)
    bank.output_shift = t.fit_output_shift(bank, codes, FIRST_FIRES + SECOND_FIRES)
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    regs = Registers(s)
    register_writes(regs)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    regs.read_all()
    s("sink 70 5")
    s("adc adc.txt")
    for period, line in FIRST_FIRES:
        s.fire(period, line)
    s(f"wait_packets {len(FIRST_FIRES)}")

    # New mask while frozen
    s(f"wait_until {FREEZE_PERIOD}")
    s.reg_write(t.CTRL, t.CTRL_FREEZE)
    s.poll(t.STATUS, t.STATUS_FROZEN, t.STATUS_FROZEN)
    frozen_writes(regs)
    second_mask = regs.mask
    s.reg_write(t.CTRL, 0)
    for period, line in SECOND_FIRES:
        s.fire(period, line)
    fires = FIRST_FIRES + SECOND_FIRES
    s(f"wait_packets {len(fires)}")
    s.reg_read(t.FIRE_DROPPED, 0)
    s.reg_read(t.FIRE_REFUSED, 0)
    s.reg_read(t.LINES_DROPPED, 0)

    # Dead lanes are not active, so they add nothing to the masked count
    masks = {p: FIRST_MASK for p, _ in FIRST_FIRES} | {p: second_mask for p, _ in SECOND_FIRES}
    masked = 0
    for period, line in fires:
        samples = t.frontend.ingest(codes, None, masks[period])
        masked += t.frontend.run_line(bank, line, samples, period,
                                      dead_mask=masks[period]).masked
    s.reg_read(MASKED_TAPS, masked)
    regs.read_all()
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=1, dropped_before=0)
                         for p, l in fires],
                  masks={str(p): m for p, m in masks.items()})


# CHECK
class Masks:
    """Front end and whole line of the run's lines under any dead mask, cached."""

    def __init__(self, checker):
        self.checker = checker
        codes = t.phantom.read_adc(checker.work / checker.expect["adc"])
        self.codes = codes.reshape(-1, CHANNELS)
        self.samples = {}
        self.cache = {}

    def run(self, line, period, mask, whole=True):
        key = (line, period, mask, whole)
        if key not in self.cache:
            if mask not in self.samples:
                self.samples[mask] = t.frontend.ingest(self.codes, None, mask)
            bank = self.checker.banks[1]
            fire_period = self.checker.origin + period
            run = t.lines.run_line if whole else t.frontend.run_line
            self.cache[key] = run(bank, line, self.samples[mask], period,
                                  fire_period=fire_period, dead_mask=mask)
        return self.cache[key]


def check_sums(checker, models, masks):
    """Beam sums, their periods and the front-end status of every line, as the sum monitor
    saw them, and the same sums with their tag on the cascade output."""
    path = checker.work / "sums.txt"
    if not path.exists():
        checker.error("no sum monitor file")
        return
    sums, status = front.read_sums(path)
    output = {}
    for period, phase, first, tag, values in cascade.read_output(checker.work / "cas_out.txt"):
        output.setdefault(period, []).append((phase, first, tag, values))
    sent = set()
    for period, line in ((item["period"], item["line"]) for item in checker.expect["lines"]):
        label = f"line {line} fired at {period}"
        fire = (checker.origin + period) & 0xFFFFFFFF
        model = models.run(line, period, masks[period])
        num = len(model.sums)
        start = checker.origin + period + checker.banks[1].entry(line)["latency"]
        rows = sums[sums[:, 1] == fire]
        if len(rows) != num or not np.array_equal(rows[:, 4], np.arange(num)):
            checker.error(f"{label}: {len(rows)} beam sums in order, expected {num}")
            continue
        if not np.array_equal(rows[:, 0], start + np.arange(num)):
            checker.error(f"{label}: beam sums not in periods F + L + n")
        bad = np.argwhere(rows[:, 7:11] != model.sums)
        if bad.size:
            k, b = bad[0]
            checker.error(f"{label}: sum of beam {b} at sample {k} is {rows[k, 7 + b]}, "
                          f"expected {model.sums[k, b]} ({len(bad)} differ)")
        found = [row for row in status if row[1] == fire]
        if len(found) != 1 or found[0][4] != model.masked:
            checker.error(f"{label}: front-end status {found}, expected masked {model.masked}")
        sent.update(start + np.arange(num))
        for n in range(num):
            wanted = [(1, n == 0, cascade.tag(line, 1), [int(v) for v in model.sums[n]])]
            if output.get(start + n) != wanted:
                checker.error(f"{label}: cascade output in period {start + n - checker.origin} "
                              f"{output.get(start + n)}, expected {wanted}")
                break
    extra = sorted(set(output) - sent)
    if extra:
        checker.error(f"{len(extra)} cascade output samples outside the lines, first in "
                      f"period {extra[0] - checker.origin}")


def check_case(checker, models, masks):
    """Every line must change without its mask, and every word of a mask, and every byte
    that the frozen writes changed, must change a line of its own mask."""
    first, second = (sorted({masks[p] for p, _ in fires})
                     for fires in (FIRST_FIRES, SECOND_FIRES))
    if len(first) != 1 or len(second) != 1:
        checker.error("the case needs one mask per set of lines")
        return
    fired = dict(FIRST_FIRES + SECOND_FIRES)
    for period, mask in masks.items():
        line = fired[period]
        dead = models.run(line, period, mask)
        live = models.run(line, period, 0)
        if np.array_equal(dead.sums, live.sums) or np.array_equal(dead.iq, live.iq):
            checker.error(f"line {line} fired at {period}: the mask changes nothing")
    variants = []
    for fires, mask in ((FIRST_FIRES, first[0]), (SECOND_FIRES, second[0])):
        for number in range(1, WORDS):
            cleared = mask & ~(0xFFFFFFFF << 32 * number)
            variants.append((f"word {number}", fires, mask, cleared))
    for byte in range(4 * WORDS):
        lane_bits = 0xFF << (8 * byte)
        if (first[0] ^ second[0]) & lane_bits:
            old = (second[0] & ~lane_bits) | (first[0] & lane_bits)
            label = f"word {byte // 4} byte {byte % 4}"
            variants.append((label, SECOND_FIRES, second[0], old))
    for label, fires, mask, other in variants:
        if all(np.array_equal(models.run(line, period, mask, whole=False).sums,
                              models.run(line, period, other, whole=False).sums)
               for period, line in fires):
            checker.error(f"mask {mask:032x}: lanes of {label} change no line")
    print(f"masks {first[0]:032x} and {second[0]:032x}, {len(variants)} words and bytes "
          f"that change a line")


def check(work):
    checker = t.Checker(work)
    masks = {int(p): m for p, m in checker.expect["masks"].items()}
    models = Masks(checker)
    checker.model = lambda generation, line, period: models.run(line, period, masks[period])
    check_case(checker, models, masks)
    checker.check_lines()
    check_sums(checker, models, masks)
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
