import numpy as np

import toplib as t

CHANNELS = 16
SEED = 71
FIRES = 18
COMMIT_AFTER = (3, 8, 13)  # fire numbers after which a commit is requested
CHECK_PERIODS = 663  # CRC check of the 16-channel shadow
MARGIN = 60  # periods kept between a predicted event and the one it races
ENTRIES = [  # samples, decimation code, partitions, discard
    (512, 1, 1, 0),
    (1024, 2, 3, 257),
    (768, 3, 4, 500),
    (256, 0, 1, 0),  # illegal decimation, dropped by the entry rule
]
NUM_LINES = 4
OUT_OF_TABLE = 5


def make_bank(rng, **settings):
    bank = t.scan_bank(CHANNELS, num_lines=NUM_LINES, num_samples=512,
                       taps=rng.standard_normal(512) * 0.02, partitions=4, **settings)
    for line, (samples, decimation, partitions, discard) in enumerate(ENTRIES):
        bank.scan[line][0] = (samples | (decimation << 14) | ((partitions - 1) << 16)
                              | (discard << 18))
    return bank


def free_period(fire, entry):
    """Period in which the packer writes the trailer and frees the slot."""
    outputs = entry["num_samples"] >> entry["decimation"]
    return t.header_period(fire, entry["discard"]) + (1 << entry["decimation"]) * outputs + 2


class Plan:
    """Fires, admissions and commits in the order the line sequencer sees them."""

    def __init__(self, bank, rng):
        self.bank = bank
        self.rng = rng
        self.fires = []  # period, line, admitted, reason
        self.admitted = []  # period, entry
        self.period = 200

    def minimum_gap(self, entry):
        if not self.admitted:
            return 0
        fire, previous = self.admitted[-1]
        blocks = t.backend.num_blocks(previous["num_samples"], previous["discard"])
        return max(t.PRI_MIN, 128 * blocks, previous["latency"] + previous["num_samples"]
                   + 256 - entry["latency"])

    def in_flight(self, period):
        return [fire for fire, entry in self.admitted if free_period(fire, entry) > period]

    def next_fire(self):
        line = int(self.rng.choice([0, 1, 2, 0, 1, 2, 3, OUT_OF_TABLE]))
        earliest = self.fires[-1][0] + 80 if self.fires else self.period
        if line >= 3:
            self.fires.append((earliest + int(self.rng.integers(0, 400)), line, False))
            return
        entry = self.bank.entry(line)
        base = self.admitted[-1][0] if self.admitted else earliest
        gap = self.minimum_gap(entry)
        if self.admitted and self.rng.random() < 0.3 and base + gap - 30 > earliest:
            period = int(self.rng.integers(max(earliest, base + gap - 500), base + gap - 30))
            self.fires.append((period, line, False))
            return
        period = max(earliest, base + gap + int(self.rng.integers(5, 300)))
        while len(self.in_flight(period - MARGIN)) >= 4:
            period += 100
        self.fires.append((period, line, True))
        self.admitted.append((period, entry))


def prepare(work):
    suffix = work.name.rsplit("_", 1)[-1]
    seed = SEED + (int(suffix) if suffix.isdigit() else 0)
    rng = np.random.default_rng(seed)
    banks = [make_bank(rng, nco_step=10240),
             make_bank(rng, nco_step=6144, gain=list(range(0x0800, 0x0800 + 64 * 32, 32)))]
    plan = Plan(banks[0], rng)
    for _ in range(FIRES):
        plan.next_fire()
    fires = plan.fires
    codes = t.random_adc(fires[-1][0] + 3500, CHANNELS, seed=seed, spread=1000)
    admitted = [(p, l) for p, l, ok in fires if ok]
    for bank in banks:
        bank.output_shift = t.fit_output_shift(bank, codes, admitted[:3])
    banks[0].write(work / "bank_a.txt")
    banks[1].write(work / "bank_b.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, 0x1FF)
    s("load_bank bank_a.txt")
    s.commit(banks[0].crc(), 1)
    s("load_bank bank_b.txt")
    s(f"sink 60 {seed}")
    s("adc adc.txt")
    for period, line, _ in fires:
        s.fire(period, line)

    # Commits alternate between the two images, because after a swap the shadow holds the
    # previous bank. A request is moved until its swap falls clear of every fire.
    swaps = []
    fire_periods = [p for p, _, _ in fires]

    def generation_at(period):
        return 1 + sum(1 for swap in swaps if swap <= period)

    for count, after in enumerate(COMMIT_AFTER):
        active = len(swaps) + 1
        request = max(fires[after][0] + 40, swaps[-1] + 10 if swaps else 0)
        busy = max([free_period(p, e) for p, e in plan.admitted
                    if generation_at(p) == active - 1], default=0)
        later = []
        while request < fire_periods[-1]:
            armed = max(request, busy) + CHECK_PERIODS
            later = [p for p in fire_periods if p >= armed]
            if later and all(abs(p - armed) > MARGIN for p in fire_periods):
                break
            later = []
            request += 50
        if not later:
            break
        swaps.append(later[0])
        s(f"wait_until {request}")
        s.commit(banks[(count + 1) % 2].crc(), active + 1, wait=False)
        s.poll(t.GENERATION, active + 1, 0xFFFF)
    generation = len(swaps) + 1

    drops = sum(1 for _, _, ok in fires if not ok)
    s(f"wait_packets {len(admitted)}")
    s("wait 1000")
    s.reg_read(t.FIRE_DROPPED, drops)
    s.reg_read(t.FIRE_REFUSED, 0)
    s.reg_read(t.LINES_DROPPED, 0)
    s.reg_read(t.GENERATION, generation)
    s.write(work / "script.txt")

    # Expected outcome per fire
    headers = [(t.header_period(p, banks[0].entry(l)["discard"]), p) for p, l in admitted]
    drop_periods = [p for p, _, ok in fires if not ok]
    expected = []
    for period, line, ok in fires:
        item = dict(period=period, line=line, outcome="complete" if ok else "absent")
        if ok:
            item["generation"] = generation_at(period)
            header = next(h for h, p in headers if p == period)
            previous = max([h for h, p in headers if h < header], default=-10 ** 9)
            if all(abs(d - h) > 15 for d in drop_periods for h in (header, previous)):
                item["dropped_before"] = sum(1 for d in drop_periods if previous < d < header)
        expected.append(item)
    names = {1: "bank_a.txt"}
    for number in range(2, generation + 1):
        names[number] = "bank_b.txt" if number % 2 == 0 else "bank_a.txt"
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt",
                  banks={str(g): f for g, f in names.items()}, lines=expected)


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
