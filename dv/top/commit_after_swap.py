import numpy as np

import toplib as t

CHANNELS = 16
SAMPLES = 1024  # the longest line at PRI_MIN: N + G = PRI_MIN
FIRST = 100
FIRES = 6


def prepare(work):
    rng = np.random.default_rng(41)
    first = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1)
    second = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1,
                         taps=rng.standard_normal(128) * 0.05, nco_step=4096)
    fires = [(FIRST + t.PRI_MIN * k, k % 4) for k in range(FIRES)]
    codes = t.random_adc(FIRST + t.PRI_MIN * FIRES + 2500, CHANNELS, seed=43, spread=1000)
    for bank in (first, second):
        bank.output_shift = t.fit_output_shift(bank, codes, fires[:2])
    first.write(work / "bank_a.txt")
    second.write(work / "bank_b.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL)
    s("load_bank bank_a.txt")
    s.commit(first.crc(), 1)
    s("load_bank bank_b.txt")
    s("sink 70 11")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)

    # Bank B swaps in at fire 1
    s(f"wait_until {fires[0][0] + 20}")
    s.commit(second.crc(), 2, wait=False)
    s.poll(t.STATUS, t.STATUS_COMMIT_ARMED, t.STATUS_COMMIT_ARMED)
    s.reg_write(t.CRC_EXPECTED, first.crc())

    # The shadow now holds bank A again, request it back at once
    s.poll(t.GENERATION, 2, 0xFFFF)
    s.reg_write(t.CTRL, t.CTRL_COMMIT)
    s.reg_read(t.STATUS, t.STATUS_SHADOW_BUSY | t.STATUS_COMMIT_PENDING,
               t.STATUS_SHADOW_BUSY | t.STATUS_COMMIT_PENDING)
    s(f"apb_expect_error {t.banks.SHADOW_BASE + 4 * t.banks.BREG_OFS + 0x3c:05x} 00000000")
    s.reg_read(t.IRQ_RAW, 0, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL)

    s(f"wait_until {fires[3][0] + 20}")
    s.reg_read(t.GENERATION, 3)
    s(f"wait_packets {FIRES}")
    s.reg_read(t.CRC_COMPUTED, first.crc())
    s.reg_read(t.IRQ_RAW, 0, t.IRQ_COMMIT_ABORT | t.IRQ_CRC_FAIL)
    s.write(work / "script.txt")

    generations = [1, 2, [2, 3], 3, 3, 3]
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt",
                  banks={"1": "bank_a.txt", "2": "bank_b.txt", "3": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=g)
                         for (p, l), g in zip(fires, generations)])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
