import numpy as np

import toplib as t
from throughput import taps as chirp_taps

SAMPLES = 1024  # N + G = PRI_MIN, the longest line at the shortest legal PRI
DISCARD = 256  # B = 10 blocks, so 128 B = PRI_MIN as well
PARTITIONS = 4
K = 32  # CAS_K_MAX, the longest time the shadow stays busy after a swap
FIRST = 100
LINES = (255, 37, 128, 201, 0)  # fired entries, spread over the whole scan table
CHECK_BOUND = 1500  # cycles from a commit request to its result, full bank
ARM_EXTRA = 263  # arming cycle X + R + 263 after the request's last access cycle X
POLL_CYCLES = 3  # one register read every three cycles, back to back
READBACK = 48  # shadow words read back before the first commit


def prefix_rows(num_channels):
    return 1060 + num_channels // 4


def full_image(num_channels, seed, taps):
    """A bank with every stored bit in use: 256 legal entries, reserved fields and words
    set at random, random apodization and gain words and four partitions of spectra."""
    rng = np.random.default_rng(seed)
    scan = t.geometry.steered_linear_scan(num_channels, 0.0, t.banks.SCAN_ENTRIES, SAMPLES)
    for index, entry in enumerate(scan.entries):
        entry.decimation = 1 + index % 3
        entry.partitions = PARTITIONS
        entry.discard = DISCARD
        entry.reserved = tuple(int(v) for v in rng.integers(0, 1 << 32, 2))
    scan = t.geometry.with_latencies(scan)
    bank = t.banks.from_scan(scan, num_channels)
    for words in bank.scan:
        words[0] |= int(rng.integers(0, 1 << 5)) << 27
        words[1] |= int(rng.integers(0, 1 << 6)) << 26
    bank.apodization = [int(v) for v in rng.integers(0, 1 << 16, t.banks.APOD_TABLE_LEN)]
    bank.gain = [int(v) for v in rng.integers(0x0400, 0x4000, t.banks.GAIN_TABLE_LEN)]
    bank.spectra = t.backend.spectra_from_taps(taps, PARTITIONS)
    bank.nco_step = int(rng.integers(0, 1 << 16))
    bank.reserved_registers = [int(v) for v in rng.integers(0, 1 << 32, 11)]
    high = [int(v) for v in rng.integers(0, 1 << 16, 5)]
    bank.num_lines = t.banks.SCAN_ENTRIES | (high[0] << 16)
    bank.start_depth |= high[1] << 16
    bank.aperture_slope |= high[2] << 16
    bank.nco_step |= high[3] << 16
    bank.high_shift = high[4] << 16
    return bank


def schedule(bank):
    """Fires exactly PRI_MIN apart, each one legal after the line before it."""
    fires = [(FIRST + t.PRI_MIN * k, line) for k, line in enumerate(LINES)]
    for previous, line in zip(LINES[:-1], LINES[1:]):
        before, entry = bank.entry(previous), bank.entry(line)
        blocks = t.backend.num_blocks(before["num_samples"], before["discard"])
        need = max(128 * blocks, before["num_samples"] + 256 + before["latency"] - entry["latency"])
        if need > t.PRI_MIN:
            raise SystemExit(f"line {line} cannot follow line {previous} at PRI_MIN")
    return fires


def finish_bank(bank, work, name, codes, fires):
    """Fit OUTPUT_SHIFT on the stored fields, then write the image with every bit."""
    bank.output_shift = bank.high_shift
    bank.write(work / name)
    stored = t.banks.load(work / name, bank.num_channels)
    bank.output_shift = bank.high_shift | t.fit_output_shift(stored, codes, fires)
    bank.write(work / name)


def prepare(work):
    channels = 128 if work.name.endswith("_128") else 16
    rng = np.random.default_rng(97)
    first = full_image(channels, 101, chirp_taps())
    second = full_image(channels, 103, rng.standard_normal(512) * 0.02)
    fires = schedule(first)
    schedule(second)
    codes = t.random_adc(FIRST + t.PRI_MIN * len(fires) + 3000, channels, seed=107, spread=700)
    finish_bank(first, work, "bank_a.txt", codes, fires[:1])
    finish_bank(second, work, "bank_b.txt", codes, fires[1:2])
    t.phantom.write_adc(work / "adc.txt", codes)
    words = first.words()
    mapped = sorted(words)
    picks = sorted(set(rng.choice(mapped, READBACK, replace=False).tolist())
                   | {mapped[0], mapped[-1], t.banks.ELEM_OFS + channels - 1,
                      t.banks.APOD_OFS, t.banks.BREG_OFS + 15, t.banks.SPEC_OFS + 1023})

    s = t.Script()
    marks = {}

    def mark(name):
        marks[name] = len([text for text in s.lines if not text.startswith("#")])

    s.reg_write(t.IRQ_ENABLE, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL | t.IRQ_LINE_DROP)
    s.reg_write(t.CASCADE, K)
    s("load_bank bank_a.txt")

    # Read-back of the stored words, and bits 31:16 of an apodization word not stored
    for offset in picks:
        s.reg_read(t.banks.SHADOW_BASE + 4 * offset, words[offset])
    apod = t.banks.SHADOW_BASE + 4 * (t.banks.APOD_OFS + 5)
    s.reg_write(apod, 0xA5C30000 | words[t.banks.APOD_OFS + 5])
    s.reg_read(apod, words[t.banks.APOD_OFS + 5])

    # Full-bank check with no line in flight: the swap follows in the arming cycle
    s.reg_write(t.CRC_EXPECTED, first.crc())
    mark("idle_request")
    s.reg_write(t.CTRL, t.CTRL_COMMIT)
    s.poll(t.GENERATION, 1, 0xFFFF)
    s.reg_read(t.CRC_COMPUTED, first.crc())
    s.reg_read(t.STATUS, t.STATUS_BANK_VALID, t.STATUS_BANK_VALID | t.STATUS_COMMIT_PENDING
               | t.STATUS_COMMIT_ARMED | t.STATUS_SHADOW_BUSY)
    s.reg_write(t.IRQ_RAW, t.IRQ_COMMIT_DONE)

    s("load_bank bank_b.txt")
    s("sink 60 29")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)

    # Full-bank check with a line in flight and the shadow free: armed until the next fire
    s(f"wait_until {fires[0][0] + 20}")
    s.reg_write(t.CRC_EXPECTED, second.crc())
    mark("busy_request")
    s.reg_write(t.CTRL, t.CTRL_COMMIT)
    s.poll(t.STATUS, t.STATUS_COMMIT_ARMED, t.STATUS_COMMIT_ARMED | t.STATUS_COMMIT_PENDING)

    # Bank A back right after the swap at the second fire, behind the busy shadow
    s.poll(t.GENERATION, 2, 0xFFFF)
    s.reg_write(t.CRC_EXPECTED, first.crc())
    mark("swap_request")
    s.reg_write(t.CTRL, t.CTRL_COMMIT)
    s.reg_read(t.STATUS, t.STATUS_SHADOW_BUSY | t.STATUS_COMMIT_PENDING,
               t.STATUS_SHADOW_BUSY | t.STATUS_COMMIT_PENDING)
    mark("free_poll")
    s.poll(t.STATUS, 0, t.STATUS_SHADOW_BUSY)
    mark("armed_poll")
    s.poll(t.STATUS, t.STATUS_COMMIT_ARMED, t.STATUS_COMMIT_ARMED | t.STATUS_COMMIT_PENDING)
    mark("after_armed")
    s(f"wait_until {fires[3][0] + 20}")
    s.reg_read(t.GENERATION, 3, 0xFFFF)
    s(f"wait_packets {len(fires)}")
    s.reg_read(t.CRC_COMPUTED, first.crc())
    s.reg_read(t.FIRE_DROPPED, 0)
    s.reg_read(t.IRQ_RAW, 0, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL | t.IRQ_LINE_DROP)
    s.write(work / "script.txt")

    generations = [1, 2, [2, 3], 3, 3]
    t.save_expect(work, num_channels=channels, adc="adc.txt",
                  banks={"1": "bank_a.txt", "2": "bank_b.txt", "3": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=g, dropped_before=0)
                         for (p, l), g in zip(fires, generations)],
                  marks=marks)


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    marks = checker.expect["marks"]
    channels = checker.num_channels
    arm = prefix_rows(channels) + ARM_EXTRA
    cycles = t.command_cycles(work)
    figures = []
    if len(cycles) <= marks["after_armed"]:
        checker.error(f"tb.log holds {len(cycles)} script commands, the run did not reach "
                      "the last measurement")
        return checker.finish()

    # A request ends in cycle X, the start of the next command. The poll that matched
    # sampled its register in its first access cycle, one before its end Y, and the read
    # before it three cycles earlier, so the event lies in [Y - 3, Y - 1].
    def window(request):
        x = cycles[request + 1]
        y = cycles[request + 2]
        return y - POLL_CYCLES - x, y - 1 - x

    def check_window(label, event, request, shift=0):
        low, high = (cycle + shift for cycle in window(request))
        figures.append(f"full-bank check, {label}: {event} {low} to {high} cycles after the "
                       f"request (specification {arm}, bound {CHECK_BOUND})")
        if high >= CHECK_BOUND:
            checker.error(f"{label}: {event} {low} to {high} cycles after the request")
        if not low <= arm <= high:
            checker.error(f"{label}: {event} in {low} to {high}, specification {arm}")

    # The generation reads one cycle late, because a read in the swap cycle returns the
    # old one.
    check_window("no line in flight", "swap", marks["idle_request"], shift=-1)
    check_window("line in flight", "armed", marks["busy_request"])

    fired = t.fire_cycles(work)
    if len(fired) == len(LINES):
        swap = fired[1]
        request = cycles[marks["swap_request"] + 1]
        free = cycles[marks["free_poll"] + 1] - 1
        armed = cycles[marks["armed_poll"] + 1] - 1
        second = fired[3]
        figures.append(
            f"request {request - swap} cycles after the swap at the fire of line {LINES[1]}; "
            f"shadow free by {free - swap}, armed by {armed - swap}, second line boundary at "
            f"{second - swap} cycles after the swap (PRI_MIN {t.PRI_MIN} periods, K = {K})")
        # The shadow became free after the read before the one that saw it free
        if armed - (free - POLL_CYCLES + 1) >= CHECK_BOUND:
            checker.error(f"check after the busy wait took up to "
                          f"{armed - free + POLL_CYCLES - 1} cycles")
        if armed >= second:
            checker.error("commit requested after a swap armed after the second line boundary")
    else:
        checker.error(f"{len(fired)} fires in tb.log, expected {len(LINES)}")
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
