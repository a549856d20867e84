import toplib as t

CHANNELS = 16
PRI = 1400


def prepare(work):
    bank = t.scan_bank(CHANNELS, num_lines=4, num_samples=512, decimation=1)
    before = [(100 + PRI * k, k % 4) for k in range(4)]
    after = [(100 + PRI * k, (k + 1) % 4) for k in range(4)]
    codes = t.random_adc(100 + PRI * 4 + 2000, CHANNELS, seed=13, spread=1000)
    bank.output_shift = t.fit_output_shift(bank, codes, after[:2])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, 0x1FF)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 60 8")
    s("adc adc.txt")
    for period, line in before:
        s.fire(period, line)

    # Reset while line 1 is on the bus and line 2 is in the front end
    s(f"wait_until {before[2][0] + 200}")
    s("reset 20")
    s("fire_after 1 0")
    s("fire_after 2 1")
    s.reg_read(t.ID, t.ID_VALUE)
    s.reg_read(t.GENERATION, 0)
    s.reg_read(t.STATUS, 0, 0xFF)
    s.reg_read(t.IRQ_RAW, 0)
    s.reg_read(t.FIRE_REFUSED, 1)
    s.reg_read(t.FIRE_DROPPED, 0)

    # The block runs normally again
    s.reg_write(t.IRQ_ENABLE, 0x1FF)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("adc adc.txt")
    for period, line in after:
        s.fire(period, line)
    s("wait_packets 1")
    s("sink 60 9")
    s(f"wait_until {after[-1][0] + 1900}")
    s.reg_read(t.FIRE_REFUSED, 1)
    s.reg_read(t.IRQ_RAW, 0, 0x1FF)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", banks={"1": "bank_a.txt"},
                  segment=1, lines=[dict(period=p, line=l, generation=1) for p, l in after])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
