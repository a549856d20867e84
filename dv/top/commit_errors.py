import numpy as np

import toplib as t

CHANNELS = 16
PRI = 1400
RESERVED_WORD = t.banks.SHADOW_BASE + 4 * (t.banks.BREG_OFS + 15)


def prepare(work):
    rng = np.random.default_rng(61)
    first = t.scan_bank(CHANNELS, num_lines=4, num_samples=512, decimation=1)
    second = t.scan_bank(CHANNELS, num_lines=4, num_samples=512, decimation=2,
                         taps=rng.standard_normal(128) * 0.05)
    fires = [(100 + PRI * k, k % 4) for k in range(6)]
    codes = t.random_adc(fires[-1][0] + 2500, CHANNELS, seed=63, spread=1000)
    for bank in (first, second):
        bank.output_shift = t.fit_output_shift(bank, codes, fires[:2])
    first.write(work / "bank_a.txt")
    second.write(work / "bank_b.txt")
    t.phantom.write_adc(work / "adc.txt", codes)
    crc = second.crc()

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, t.IRQ_CRC_FAIL | t.IRQ_COMMIT_ABORT)
    s("load_bank bank_a.txt")
    s.commit(first.crc(), 1)
    s("load_bank bank_b.txt")
    s("sink 70 15")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)

    # Wrong CRC, the old bank stays
    s(f"wait_until {fires[0][0] + 50}")
    s.commit(crc ^ 1, 2, wait=False)
    s("wait_irq")
    s.reg_read(t.IRQ_RAW, t.IRQ_CRC_FAIL, t.IRQ_CRC_FAIL | t.IRQ_COMMIT_ABORT)
    s.reg_read(t.CRC_COMPUTED, crc)
    s.reg_read(t.STATUS, 0, t.STATUS_COMMIT_PENDING | t.STATUS_COMMIT_ARMED)
    s.reg_write(t.IRQ_RAW, t.IRQ_CRC_FAIL)

    # A shadow write during the check aborts it, even with the same value
    s(f"wait_until {fires[1][0] + 50}")
    s.commit(crc, 2, wait=False)
    s("wait 100")
    s(f"apb_write {RESERVED_WORD:05x} {second.registers()[15]:08x}")
    s("wait_irq")
    s.reg_read(t.IRQ_RAW, t.IRQ_COMMIT_ABORT, t.IRQ_CRC_FAIL | t.IRQ_COMMIT_ABORT)
    s.reg_read(t.STATUS, 0, t.STATUS_COMMIT_PENDING | t.STATUS_COMMIT_ARMED)
    s.reg_write(t.IRQ_RAW, t.IRQ_COMMIT_ABORT)

    # Armed, then a write aborts it before the next fire
    s(f"wait_until {fires[2][0] + 50}")
    s.commit(crc, 2, wait=False)
    s.poll(t.STATUS, t.STATUS_COMMIT_ARMED, t.STATUS_COMMIT_ARMED)
    s(f"apb_write {RESERVED_WORD:05x} {second.registers()[15]:08x}")
    s.reg_read(t.IRQ_RAW, t.IRQ_COMMIT_ABORT, t.IRQ_CRC_FAIL | t.IRQ_COMMIT_ABORT)
    s.reg_read(t.STATUS, 0, t.STATUS_COMMIT_PENDING | t.STATUS_COMMIT_ARMED)
    s.reg_write(t.IRQ_RAW, t.IRQ_COMMIT_ABORT)

    # A good commit swaps at fire 4
    s(f"wait_until {fires[3][0] + 50}")
    s.commit(crc, 2, wait=False)
    s(f"wait_packets {len(fires)}")
    s.reg_read(t.GENERATION, 2)
    s.reg_read(t.IRQ_RAW, 0, t.IRQ_CRC_FAIL | t.IRQ_COMMIT_ABORT)
    s.write(work / "script.txt")

    generations = [1, 1, 1, 1, 2, 2]
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt",
                  banks={"1": "bank_a.txt", "2": "bank_b.txt"},
                  lines=[dict(period=p, line=l, generation=g)
                         for (p, l), g in zip(fires, generations)])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
