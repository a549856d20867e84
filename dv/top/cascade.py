import math

import numpy as np

import toplib as t
from lbf_model import cascade as cas  # noqa: E402

CHANNELS = 16  # per chip
LANES = 2 * CHANNELS  # elements 0 to 15 on the partner chip, 16 to 31 on ours
SAMPLES = 256
PRI = 1400
FIRST_FIRE = 100
GENERATION = 1
DEPTHS = (40.0, 90.0, 130.0)  # point targets along beams 1 and 2, samples


# CONFIGURATION
def two_chip_scan(num_lines=4, samples=SAMPLES, partitions=1, discard=0):
    """Lines of a 32-element linear array, with one latency that suits both halves."""
    array = t.geometry.linear_array(LANES)
    ex, _ = array.position
    scan = t.geometry.Scan(array, start_depth=32, aperture_slope=t.geometry.f_number_slope(1.0))
    centers = np.linspace(ex[4], ex[-5], num_lines)
    for line, center in enumerate(centers):
        theta = math.radians((-10, 0, 12, 5)[line % 4])
        scan.entries.append(t.geometry.ScanEntry(
            t.geometry.linear_beams(array, center, theta), samples, decimation=1,
            partitions=partitions, discard=discard))
    chips = chip_banks(scan)
    for line, entry in enumerate(scan.entries):
        low, high = t.geometry.L_MIN, t.geometry.L_MAX
        for bank in chips:
            bank_low, bank_high = t.frontend.latency_bounds(bank, line, CHANNELS)
            low, high = max(low, bank_low), min(high, bank_high)
        if low > high:
            raise ValueError(f"line {line}: no latency suits both chips")
        entry.latency = low
    return scan


def chip_banks(scan, **settings):
    """Bank of the partner chip (elements 0 to 15) and of ours (16 to 31)."""
    words = scan.array.element_words()
    result = []
    for chip in range(2):
        bank = t.banks.from_scan(scan, CHANNELS, **settings)
        bank.elements = words[chip * CHANNELS:(chip + 1) * CHANNELS]
        result.append(bank)
    return result


def phantom_codes(scan, fires, periods):
    targets = [t.phantom.target_on_beam(beam, r, 0.3)
               for entry in scan.entries for beam in entry.beams[1:3] for r in DEPTHS]
    signal = np.zeros((periods, LANES))
    for period, line in fires:
        transmit = t.phantom.Transmit.along(scan.entries[line].beams[1])
        signal += t.phantom.echoes(scan.array, targets, transmit, periods, period)
    signal += 0.02 * np.random.default_rng(5).standard_normal(signal.shape)
    return t.phantom.adc_codes(signal)


def chirp_taps():
    """Linear chirp matched filter of 512 taps."""
    n = np.arange(512)
    chirp = np.sin(2 * np.pi * (0.08 * n + 0.15 * n * n / 1024)) * np.hanning(512)
    return chirp[::-1] * 1.5 / np.abs(np.fft.fft(chirp, 512)).max()


# MODEL
class Model:
    """Front ends of both chips, the partner stream at our inputs and our packets."""

    def __init__(self, partner_bank, our_bank, codes, origin=0):
        self.banks = (partner_bank, our_bank)
        samples = t.frontend.ingest(codes)
        self.samples = (samples[:, :CHANNELS], samples[:, CHANNELS:])
        self.origin = origin
        self.fronts = {}

    def front(self, chip, line, period):
        key = (chip, line, period)
        if key not in self.fronts:
            self.fronts[key] = t.frontend.run_line(self.banks[chip], line, self.samples[chip],
                                                   period, self.origin + period)
        return self.fronts[key]

    def start(self, line, period):
        """Period in which our sample 0 leaves the adder trees and cas_*_o."""
        return period + self.banks[1].entry(line)["latency"]

    def partner_stream(self, partners, phase):
        """Partner samples at our inputs from the scripted partner lines, in the tick cycle
        (phase 0, the cascade model) or the second cycle (1, a partner chip)."""
        stream = []
        for item in partners:
            line, period = item["line"], item["period"]
            sums = self.front(0, line, period).sums
            if item.get("saturate"):
                # Partner sums near full scale with the sign of ours, so that the addition
                # clamps wherever our sum exceeds 2^12.
                ours = self.front(1, line, period).sums
                sums = np.where(ours >= 0, 1, -1) * ((1 << 23) - (1 << 12))
            begin = item.get("start", self.start(line, period) + item.get("skew", 0))
            line_tag = cas.tag(item.get("tag_line", line), item.get("generation", GENERATION))
            if item.get("extra"):
                sums = np.concatenate([sums, sums[:item["extra"]]])
            stream += cas.line_stream(line_tag, sums, begin, item.get("gaps", ()),
                                      item.get("stop"), phase)
            if item.get("headless"):
                # Samples without a first ahead of the line, as after a partner reset
                fragment = cas.line_stream(line_tag, sums[:item["headless"]],
                                           begin - 2 * item["headless"], phase=phase)
                fragment[0].first = False
                stream += fragment
        return stream

    def cascade(self, fires, partners, k_of, phase, enable_of=lambda period: True,
                generation_of=lambda period: GENERATION):
        """Cascade results of our lines in fire order, with K, the enable and our
        generation from the period of the fire, and the counts."""
        stream = self.partner_stream(partners, phase)
        ours = [cas.OurLine(cas.tag(line, generation_of(period)), period,
                            self.banks[1].entry(line)["latency"], k_of(period),
                            self.front(1, line, period).sums)
                for period, line in fires]
        def enable(cycle):
            previous = [p for p, _ in fires if 2 * p <= cycle]
            return enable_of(previous[-1] if previous else fires[0][0])
        return cas.run(ours, stream, enable)

    def line(self, line, period, result):
        bank = self.banks[1]
        front = self.front(1, line, period)
        rf, iq, saturation = t.lines.back_end(bank, bank.entry(line), result.sums)
        return t.lines.LineExpect(iq, result.sums, rf, front.masked, front.trk_fault,
                                  saturation, result.status)


def fit_shift(model, fires, partners, k_of, phase, headroom=0.5):
    for bank in model.banks:
        bank.output_shift = 0
    peak = 1
    results, _ = model.cascade(fires, partners, k_of, phase)
    for (period, line), result in zip(fires, results):
        for sums in (result.sums, model.front(0, line, period).sums):
            _, iq, _ = t.lines.back_end(model.banks[1], model.banks[1].entry(line), sums)
            peak = max(peak, int(np.abs(iq.real).max()), int(np.abs(iq.imag).max()))
    shift = max(0, math.ceil(math.log2(peak / (headroom * 32767))))
    for bank in model.banks:
        bank.output_shift = shift


def enable_schedule(disable_at):
    return lambda period: disable_at is None or period < disable_at


def k_schedule(changes):
    """K of a line from [(first fire period, K), ...]."""
    def k_of(period):
        value = 0
        for start, k in changes:
            if period >= start:
                value = k
        return value
    return k_of


# CASES
def case_two_chip():
    k = cas.K_MAX
    skews = [0, k // 2, k, k + 1, 0]
    fires = [(FIRST_FIRE + PRI * i, i % 4) for i in range(len(skews))]
    partners = [dict(period=p, line=l, skew=s) for (p, l), s in zip(fires, skews)]
    return dict(chips=2, k=[(0, k)], fires=fires, partners=partners, sink=70)


def case_late():
    k = 4
    fires = [(FIRST_FIRE + PRI * i, i % 4) for i in range(4)]
    partners = [dict(period=fires[0][0], line=fires[0][1], skew=k),
                dict(period=fires[1][0], line=fires[1][1], skew=k + 3),
                dict(period=fires[2][0], line=fires[2][1], skew=1, gaps=[(100, k)]),
                dict(period=fires[3][0], line=fires[3][1], skew=0, saturate=True)]
    return dict(chips=1, k=[(0, k)], fires=fires, partners=partners, sink=80)


def case_stop():
    k = 5
    fires = [(FIRST_FIRE + PRI * i, i % 4) for i in range(3)]
    partners = [dict(period=fires[0][0], line=fires[0][1], skew=2),
                dict(period=fires[1][0], line=fires[1][1], skew=2, stop=150),
                dict(period=fires[2][0], line=fires[2][1], skew=2)]
    return dict(chips=1, k=[(0, k)], fires=fires, partners=partners, sink=80)


def case_generation():
    # The first line's partner follows 12 samples without a first and sends 20 samples
    # past N. The second carries the next generation, the third a line index we never
    # fired, and the fourth is on time.
    k = 3
    fires = [(FIRST_FIRE + PRI * i, i % 4) for i in range(4)]
    partners = [dict(period=fires[0][0], line=fires[0][1], skew=1, headless=12, extra=20),
                dict(period=fires[1][0], line=fires[1][1], skew=1, generation=GENERATION + 1),
                dict(period=fires[2][0], line=fires[2][1], skew=2, tag_line=9),
                dict(period=fires[3][0], line=fires[3][1], skew=0)]
    return dict(chips=1, k=[(0, k)], fires=fires, partners=partners, sink=80)


def case_k_change():
    # Line 0 at K = 0, then K = 10 written while idle. A write of K = 3 while line 1 is
    # in flight is refused: its partner at skew 8 would be late if K had dropped to 3.
    # Line 2 runs with the enable cleared while idle, and its partner is ignored.
    gap = 2600
    fires = [(FIRST_FIRE, 0), (FIRST_FIRE + gap, 1), (FIRST_FIRE + 2 * gap, 2)]
    partners = [dict(period=fires[0][0], line=0, skew=0),
                dict(period=fires[1][0], line=1, skew=8),
                dict(period=fires[2][0], line=2, skew=10, generation=GENERATION + 3)]
    return dict(chips=1, k=[(0, 0), (fires[1][0], 10)], fires=fires, partners=partners,
                sink=100, refused_k=3, disable_at=fires[2][0])


def case_early_stale():
    # Line 0's partner runs 70 periods early and fills the FIFO. A second partner line
    # with line 0's tag arrives while line 1 waits for its own, and is discarded as older.
    k = 4
    fires = [(FIRST_FIRE + PRI * i, i % 4) for i in range(3)]
    start1 = fires[1][0] + 464 - 200
    partners = [dict(period=fires[0][0], line=fires[0][1], skew=-70),
                dict(period=fires[0][0], line=fires[0][1], start=start1, stop=100),
                dict(period=fires[1][0], line=fires[1][1], skew=1),
                dict(period=fires[2][0], line=fires[2][1], skew=k)]
    return dict(chips=1, k=[(0, k)], fires=fires, partners=partners, sink=80)


def case_target_pri():
    # Long: two 8,192-sample lines of 68 blocks at the target PRI, 512 taps, K = 32. The
    # first line's partner misses one sample in mid-line, the second is intact.
    k = cas.K_MAX
    pri = 8704
    fires = [(FIRST_FIRE, 0), (FIRST_FIRE + pri, 1)]
    partners = [dict(period=fires[0][0], line=0, skew=k, gaps=[(5000, 1)]),
                dict(period=fires[1][0], line=1, skew=k)]
    return dict(chips=1, k=[(0, k)], fires=fires, partners=partners, sink=60, pri=pri,
                samples=8192, partitions=4, discard=511)


def case_random(seed):
    """Six lines at a random K, each with a partner drawn from the cases above."""
    rng = np.random.default_rng(seed)
    k = int(rng.integers(0, cas.K_MAX + 1))
    samples = int(rng.choice([256, 1024]))
    fires = [(FIRST_FIRE + PRI * i, i % 4) for i in range(6)]
    kinds = ["ontime", "early", "late", "gap", "stop", "generation", "index", "stale",
             "absent"]
    partners = []
    for index, (period, line) in enumerate(fires):
        kind = kinds[int(rng.integers(len(kinds)))]
        item = dict(period=period, line=line, kind=kind,
                    skew=int(rng.choice([rng.integers(-40, k + 1), k])))
        if kind == "early":
            item["skew"] = int(rng.integers(-120, k - 64))
        elif kind == "late":
            item["skew"] = k + int(rng.choice([1, rng.integers(1, 7)]))
        elif kind == "gap":
            item["gaps"] = [(int(rng.integers(1, samples - 1)), int(rng.integers(1, 4)))]
        elif kind == "stop":
            item["stop"] = int(rng.integers(1, samples))
        elif kind == "generation":
            item["generation"] = GENERATION + int(rng.integers(1, 16))
        elif kind == "index":
            item["tag_line"] = int(rng.integers(100, 200))
        elif kind == "stale" and index > 0:
            previous = fires[index - 1]
            partners.append(dict(period=previous[0], line=previous[1], stop=50,
                                 start=period + 464 - 300))
        if rng.random() < 0.3:
            item["headless"] = int(rng.integers(1, 20))
        if rng.random() < 0.3:
            item["extra"] = int(rng.integers(1, 30))
        if kind != "absent":
            partners.append(item)
    return dict(chips=1, k=[(0, k)], fires=fires, partners=partners, sink=70,
                samples=samples)


CASES = {
    "top_cascade_target_pri": case_target_pri,
    "top_cascade_early_stale": case_early_stale,
    "top_cascade_two_chip": case_two_chip,
    "top_cascade_late": case_late,
    "top_cascade_stop": case_stop,
    "top_cascade_generation": case_generation,
    "top_cascade_k_change": case_k_change,
}


# PREPARATION
def write_lanes(work, codes, chips):
    """The lanes of the simulated chips for the testbench, and all 32 for the model."""
    t.phantom.write_adc(work / "phantom.txt", codes)
    t.phantom.write_adc(work / "adc.txt", codes[:, LANES - chips * CHANNELS:])


def load_expect_lanes(work):
    return t.load_expect(work)["lanes"]


def cascade_word(k, enable=True):
    return k | (t.CASCADE_ENABLE if enable else 0)


def commit_both(s, banks, chips):
    """Load and commit our bank, and the partner chip's bank when it is simulated."""
    for chip, bank in ((0, banks[0]), (1, banks[1]))[2 - chips:]:
        if chips == 2:
            s(f"chip {chip}")
        s.reg_write(t.IRQ_ENABLE, t.IRQ_CASCADE)
        s(f"load_bank bank_{chip}.txt")
        s.commit(bank.crc(), GENERATION)


def prepare(work):
    if work.name == "top_cascade_reset":
        prepare_reset(work)
        return
    if work.name == "top_cascade_two_chip_commit":
        prepare_commit(work)
        return
    if work.name.startswith("top_cascade_random_"):
        case = case_random(int(work.name.rsplit("_", 1)[1]))
    else:
        case = CASES[work.name.removesuffix("_macros")]()
    fires, partners = case["fires"], case["partners"]
    k_of = k_schedule(case["k"])
    scan = two_chip_scan(samples=case.get("samples", SAMPLES),
                         partitions=case.get("partitions", 1), discard=case.get("discard", 0))
    spectra = (t.backend.unit_spectra() if case.get("partitions", 1) == 1
               else t.backend.spectra_from_taps(chirp_taps(), case["partitions"]))
    banks = chip_banks(scan, spectra=spectra, nco_step=round(5 / 32 * (1 << 16)))
    periods = fires[-1][0] + case.get("pri", PRI) + 200
    codes = phantom_codes(scan, fires, periods)
    model = Model(*banks, codes)
    phase = 1 if case["chips"] == 2 else 0
    enable_of = enable_schedule(case.get("disable_at"))
    fit_shift(model, fires, partners, k_of, phase)
    results, total = model.cascade(fires, partners, k_of, phase, enable_of)
    for chip, bank in enumerate(banks):
        bank.write(work / f"bank_{chip}.txt")
    write_lanes(work, codes, case["chips"])

    s = t.Script()
    commit_both(s, banks, case["chips"])
    if case["chips"] == 2:
        s("chip 1")
    s.reg_write(t.CASCADE, cascade_word(case["k"][0][1]))
    s.reg_read(t.CASCADE, cascade_word(case["k"][0][1]))
    s(f"sink {case['sink']} 3")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)
    if case["chips"] == 1:
        stream = model.partner_stream(partners, phase)
        start = min(sample.period for sample in stream)
        cas.write_stream(work / "partner.txt", stream, start)
        s(f"cascade_play partner.txt {start}")
    else:
        s(f"cascade_skew {partners[0].get('skew', 0)}")

    for index, (period, line) in enumerate(fires):
        if case["chips"] == 2 and index > 0:
            s(f"wait_until {period - 60}")
            s(f"cascade_skew {partners[index].get('skew', 0)}")
        word = cascade_word(k_of(period), enable_of(period))
        if index > 0 and word != cascade_word(k_of(fires[index - 1][0]),
                                             enable_of(fires[index - 1][0])):
            # K or the enable changes while no line is in flight
            s(f"wait_packets {index}")
            s.reg_write(t.CASCADE, word)
            s.reg_read(t.CASCADE, word)
            s(f"apb_expect_error {t.CASCADE:05x} {cascade_word(cas.K_MAX + 1):08x}")
            s.reg_read(t.CASCADE, word)
        if "refused_k" in case and index == 1:
            s(f"wait_until {period + 300}")
            s(f"apb_expect_error {t.CASCADE:05x} {cascade_word(case['refused_k']):08x}")
            s(f"apb_expect_error {t.CASCADE:05x} {cascade_word(k_of(period), False):08x}")
            s.reg_read(t.CASCADE, cascade_word(k_of(period)))

    s(f"wait_packets {len(fires)}")
    s.reg_read(t.CAS_LATE, total["late"])
    s.reg_read(t.CAS_MISMATCH, total["mismatch"])
    s.reg_read(t.CAS_STALE, total["stale"])
    s.reg_read(t.CAS_OVERFLOW, total["overflow"])
    flagged = any(total.values())
    s.reg_read(t.IRQ_RAW, t.IRQ_CASCADE if flagged else 0, t.IRQ_CASCADE)
    s.reg_read(t.IRQ_STATUS, t.IRQ_CASCADE if flagged else 0, t.IRQ_CASCADE)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", phantom="phantom.txt",
                  lanes=LANES if case["chips"] == 2 else CHANNELS,
                  banks={str(GENERATION): "bank_1.txt"}, partner_bank="bank_0.txt",
                  chips=case["chips"], k=case["k"], partners=partners,
                  disable_at=case.get("disable_at"),
                  lines=[dict(period=p, line=l, generation=GENERATION) for p, l in fires],
                  status=[r.status for r in results], counts=total)


def prepare_reset(work):
    """Reset in the middle of a line with the partner running, an APB read in the first
    cycle after it, then lines with a partner again."""
    k = 3
    before = [(FIRST_FIRE, 0), (FIRST_FIRE + PRI, 1)]
    after = [(FIRST_FIRE + PRI * i, (i + 2) % 4) for i in range(3)]
    partners_before = [dict(period=p, line=l, skew=2) for p, l in before]
    partners = [dict(period=p, line=l, skew=(2, k, 0)[i]) for i, (p, l) in enumerate(after)]
    k_of = k_schedule([(0, k)])
    scan = two_chip_scan()
    banks = chip_banks(scan, spectra=t.backend.unit_spectra(),
                       nco_step=round(5 / 32 * (1 << 16)))
    periods = after[-1][0] + PRI + 200
    codes = phantom_codes(scan, after, periods)
    model = Model(*banks, codes)
    fit_shift(model, after, partners, k_of, 0)
    results, total = model.cascade(after, partners, k_of, 0)
    for chip, bank in enumerate(banks):
        bank.write(work / f"bank_{chip}.txt")
    write_lanes(work, codes, 1)
    for name, items in (("partner_before.txt", partners_before), ("partner.txt", partners)):
        stream = model.partner_stream(items, 0)
        cas.write_stream(work / name, stream, min(sample.period for sample in stream))

    s = t.Script()
    commit_both(s, banks, 1)
    s.reg_write(t.CASCADE, cascade_word(k))
    s("sink 80 4")
    s("adc adc.txt")
    for period, line in before:
        s.fire(period, line)
    start = min(x.period for x in model.partner_stream(partners_before, 0))
    s(f"cascade_play partner_before.txt {start}")

    # Reset while line 1 and its partner line are half way through the cascade
    s(f"wait_until {before[1][0] + scan.entries[1].latency + k + SAMPLES // 2}")
    s("reset 20")
    s.reg_read(t.CASCADE, 0)
    s.reg_read(t.ID, t.ID_VALUE)
    for register in (t.CAS_LATE, t.CAS_MISMATCH, t.CAS_STALE, t.CAS_OVERFLOW, t.IRQ_RAW,
                     t.GENERATION):
        s.reg_read(register, 0)

    s.reg_write(t.IRQ_ENABLE, t.IRQ_CASCADE)
    s("load_bank bank_1.txt")
    s.commit(banks[1].crc(), GENERATION)
    s.reg_write(t.CASCADE, cascade_word(k))
    s.reg_read(t.CASCADE, cascade_word(k))
    s("adc adc.txt")
    for period, line in after:
        s.fire(period, line)
    start = min(x.period for x in model.partner_stream(partners, 0))
    s(f"cascade_play partner.txt {start}")
    s(f"wait_until {after[-1][0] + 2000}")
    s.reg_read(t.CAS_LATE, total["late"])
    s.reg_read(t.CAS_MISMATCH, total["mismatch"])
    s.reg_read(t.CAS_STALE, total["stale"])
    s.reg_read(t.CAS_OVERFLOW, total["overflow"])
    s.reg_read(t.IRQ_RAW, t.IRQ_CASCADE if any(total.values()) else 0, t.IRQ_CASCADE)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", phantom="phantom.txt",
                  lanes=CHANNELS,
                  banks={str(GENERATION): "bank_1.txt"}, partner_bank="bank_0.txt",
                  chips=1, k=[(0, k)], partners=partners, segment=1,
                  lines=[dict(period=p, line=l, generation=GENERATION) for p, l in after],
                  status=[r.status for r in results], counts=total)


def prepare_commit(work):
    """Two chips that commit on different fires: the partner chip takes generation 2
    before the second line and our chip before the third, so the second line's partner
    carries the wrong generation."""
    k = 12
    pri = 3200
    fires = [(FIRST_FIRE + pri * i, i % 4) for i in range(4)]
    theirs = [GENERATION, GENERATION + 1, GENERATION + 1, GENERATION + 1]
    ours = [GENERATION, GENERATION, GENERATION + 1, GENERATION + 1]
    partners = [dict(period=p, line=l, skew=(0, 5, k, 3)[i], generation=theirs[i])
                for i, (p, l) in enumerate(fires)]
    k_of = k_schedule([(0, k)])
    generation_of = dict((p, g) for (p, _), g in zip(fires, ours)).get
    scan = two_chip_scan()
    banks = chip_banks(scan, spectra=t.backend.unit_spectra(),
                       nco_step=round(5 / 32 * (1 << 16)))
    codes = phantom_codes(scan, fires, fires[-1][0] + PRI + 200)
    model = Model(*banks, codes)
    fit_shift(model, fires, partners, k_of, 1)
    results, total = model.cascade(fires, partners, k_of, 1, generation_of=generation_of)
    for chip, bank in enumerate(banks):
        bank.write(work / f"bank_{chip}.txt")
    write_lanes(work, codes, 2)

    # Each shadow is loaded again after the first commit, so that a second commit needs
    # only the check.
    s = t.Script()
    for chip, bank in enumerate(banks):
        s(f"chip {chip}")
        s.reg_write(t.IRQ_ENABLE, t.IRQ_CASCADE)
        s(f"load_bank bank_{chip}.txt")
        s.commit(bank.crc(), GENERATION)
        s(f"load_bank bank_{chip}.txt")
    s("chip 1")
    s.reg_write(t.CASCADE, cascade_word(k))
    s("sink 70 5")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)
    s(f"cascade_skew {partners[0]['skew']}")
    for index, (period, _) in enumerate(fires[1:], 1):
        for chip, generations in ((0, theirs), (1, ours)):
            if generations[index] != generations[index - 1]:
                s(f"wait_until {period - 1500}")
                s(f"chip {chip}")
                s.commit(banks[chip].crc(), generations[index])
                s("chip 1")
        s(f"wait_until {period - 60}")
        s(f"cascade_skew {partners[index]['skew']}")
    s(f"wait_packets {len(fires)}")
    s.reg_read(t.CAS_LATE, total["late"])
    s.reg_read(t.CAS_MISMATCH, total["mismatch"])
    s.reg_read(t.CAS_STALE, total["stale"])
    s.reg_read(t.CAS_OVERFLOW, total["overflow"])
    s.reg_read(t.IRQ_RAW, t.IRQ_CASCADE if any(total.values()) else 0, t.IRQ_CASCADE)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", phantom="phantom.txt",
                  lanes=LANES, banks={str(g): "bank_1.txt" for g in set(ours)},
                  partner_bank="bank_0.txt", chips=2, k=[(0, k)], partners=partners,
                  lines=[dict(period=p, line=l, generation=g)
                         for (p, l), g in zip(fires, ours)],
                  status=[r.status for r in results], counts=total)


# CHECK
class CascadeChecker(t.Checker):
    def __init__(self, work):
        super().__init__(work, first_lane=load_expect_lanes(work) - CHANNELS)
        expect = self.expect
        self.k_of = k_schedule(expect["k"])
        partner_bank = t.banks.load(self.work / expect["partner_bank"], CHANNELS)
        codes = t.phantom.read_adc(self.work / expect["phantom"]).reshape(-1, LANES)
        self.cascade_model = Model(partner_bank, self.banks[min(self.banks)], codes,
                                   self.origin)
        generations = {item["period"]: item["generation"] for item in expect["lines"]}
        fires = [(item["period"], item["line"]) for item in expect["lines"]]
        phase = 1 if expect["chips"] == 2 else 0
        results, self.counts = self.cascade_model.cascade(
            fires, expect["partners"], self.k_of, phase,
            enable_schedule(expect.get("disable_at")), generations.get)
        self.results = dict(zip(fires, results))
        if self.counts != expect["counts"]:
            self.error(f"the model's counts changed since prep: {self.counts}")
        for (period, line), status in zip(fires, expect["status"]):
            if self.results[(period, line)].status != status:
                self.error(f"line {line} at {period}: the model's flags changed since prep")

    def model(self, generation, line, period):
        key = (generation, line, period)
        if key not in self.cache:
            result = self.results[(period, line)]
            self.cache[key] = self.cascade_model.line(line, period, result)
        return self.cache[key]

    def check_output(self, chip_sums, chip_generation):
        """The cascade output of the chip recorded by the cascade model: its own sums, its
        tag, sample 0 marked first, in the periods the specification gives."""
        try:
            rows = cas.read_output(self.work / "cas_out.txt")
        except ValueError as error:
            self.error(f"cas_out.txt: unknown value on the cascade output ({error})")
            return
        if self.origin is None:
            self.error("no adc origin in fires.txt")
            return
        by_period = {}
        for period, *row in rows:
            if period - self.origin in by_period:
                self.error(f"two cascade output samples in period {period - self.origin}")
            by_period[period - self.origin] = row
        expected = set()
        for (period, line) in self.results:
            sums = chip_sums(line, period)
            begin = self.cascade_model.start(line, period)
            for n, row in enumerate(sums):
                expected.add(begin + n)
                seen = by_period.get(begin + n)
                want = (1, n == 0, cas.tag(line, chip_generation(line, period)),
                        [int(v) for v in row])
                if seen is None:
                    self.error(f"line {line} at {period}: no cascade output sample {n}")
                    break
                if (seen[0], seen[1], seen[2], list(seen[3])) != want:
                    self.error(f"line {line} at {period}: cascade output sample {n} "
                               f"{seen}, expected {want}")
                    break
        extra = sorted(set(by_period) - expected)
        if extra:
            self.error(f"{len(extra)} cascade output samples outside the lines, first in "
                       f"period {extra[0]}")


def check_irq(checker):
    """irq_o rises if and only if a cascade counter counted (IRQ_ENABLE holds bit 9 only)."""
    raised = "irq 1" in (checker.work / "tb.log").read_text()
    if raised != any(checker.expect["counts"].values()):
        checker.error(f"irq_o {'raised' if raised else 'never raised'}, counts "
                      f"{checker.expect['counts']}")


def check(work):
    checker = CascadeChecker(work)
    checker.check_lines()
    check_irq(checker)
    model = checker.cascade_model
    expect = checker.expect
    chip = 0 if expect["chips"] == 2 else 1
    ours = {item["period"]: item["generation"] for item in expect["lines"]}
    theirs = {item["period"]: item.get("generation", GENERATION) for item in expect["partners"]}
    generation = theirs if chip == 0 else ours
    checker.check_output(lambda line, period: model.front(chip, line, period).sums,
                         lambda line, period: generation[period])
    figures = [f"cascade flags per line {expect['status']}, counters {expect['counts']}"]
    if expect["chips"] == 2:
        partner = t.Checker(work, packet_file="packets_partner.txt")
        partner.expect["lines"] = [dict(item, generation=theirs[item["period"]])
                                   for item in expect["lines"]]
        partner.banks = {g: model.banks[0] for g in set(theirs.values())}
        partner.check_lines()
        checker.errors += [f"partner chip: {text}" for text in partner.errors]
        figures.append(f"{len(partner.packets)} packets of the partner chip checked")
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
