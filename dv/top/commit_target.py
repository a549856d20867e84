import numpy as np

import toplib as t
from throughput import CHANNELS, DISCARD, FIRST, PRI, SAMPLES, taps

FIRES = 4


def prepare(work):
    rng = np.random.default_rng(81)
    first = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1,
                        partitions=4, discard=DISCARD, taps=taps(), nco_step=10240)
    second = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1,
                         partitions=4, discard=DISCARD,
                         taps=taps() + rng.standard_normal(512) * 0.002, nco_step=9216)
    fires = [(FIRST + PRI * k, k % 4) for k in range(FIRES)]
    codes = t.random_adc(FIRST + PRI * FIRES + 3000, CHANNELS, seed=83, spread=600)
    for bank in (first, second):
        bank.output_shift = t.fit_output_shift(bank, codes, fires[:1])
    first.write(work / "bank_a.txt")
    second.write(work / "bank_b.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL | t.IRQ_LINE_DROP)
    s("load_bank bank_a.txt")
    s.commit(first.crc(), 1)
    s("load_bank bank_b.txt")
    s("sink 60 17")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)

    # Bank B swaps in at fire 1, and bank A is requested back right after the swap
    s(f"wait_until {fires[0][0] + 20}")
    s.commit(second.crc(), 2, wait=False)
    s.poll(t.STATUS, t.STATUS_COMMIT_ARMED, t.STATUS_COMMIT_ARMED)
    s.reg_write(t.CRC_EXPECTED, first.crc())
    s.poll(t.GENERATION, 2, 0xFFFF)
    s.reg_write(t.CTRL, t.CTRL_COMMIT)
    s.reg_read(t.STATUS, t.STATUS_SHADOW_BUSY | t.STATUS_COMMIT_PENDING,
               t.STATUS_SHADOW_BUSY | t.STATUS_COMMIT_PENDING)
    s(f"wait_until {fires[3][0] + 20}")
    s.reg_read(t.GENERATION, 3)
    s(f"wait_packets {FIRES}")
    s.reg_read(t.IRQ_RAW, 0, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL | t.IRQ_LINE_DROP)
    s.write(work / "script.txt")

    generations = [1, 2, [2, 3], 3]
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt",
                  banks={"1": "bank_a.txt", "2": "bank_b.txt", "3": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=g, dropped_before=0)
                         for (p, l), g in zip(fires, generations)])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    found = checker.packet_of(FIRST + 2 * PRI)
    figures = [f"line fired one PRI after the swap carries generation {found[0].generation}"
               ] if found else []
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
