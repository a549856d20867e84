import toplib as t

CHANNELS = 16
PRI = 1400
FIRST = 100
FIRES = 8
FREEZE_AFTER = 2  # freeze between this fire and the next


def prepare(work):
    bank = t.scan_bank(CHANNELS, num_lines=4, num_samples=512, decimation=1)
    fires = [(FIRST + PRI * k, k % 4) for k in range(FIRES)]
    resume = (FIRST + PRI * FIRES, 1)
    codes = t.random_adc(resume[0] + 2000, CHANNELS, seed=7, spread=1000)
    bank.output_shift = t.fit_output_shift(bank, codes, fires[:2])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, t.IRQ_FROZEN)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 60 4")
    s("adc adc.txt")
    for period, line in fires + [resume]:
        s.fire(period, line)

    s(f"wait_until {fires[FREEZE_AFTER][0] + 700}")
    s.reg_write(t.CTRL, t.CTRL_FREEZE)
    s.reg_read(t.STATUS, t.STATUS_FREEZING, t.STATUS_FREEZING | t.STATUS_FROZEN)
    s("wait_irq")
    s.reg_read(t.STATUS, t.STATUS_FROZEN, t.STATUS_FREEZING | t.STATUS_FROZEN)
    s.reg_read(t.IRQ_RAW, t.IRQ_FROZEN, t.IRQ_FROZEN)

    # Still frozen once the sequencer has stopped firing
    s(f"wait_until {fires[-1][0] + 200}")
    s.reg_read(t.STATUS, t.STATUS_FROZEN, t.STATUS_FREEZING | t.STATUS_FROZEN)
    s.reg_read(t.FIRE_REFUSED, FIRES - FREEZE_AFTER - 1)
    s.reg_read(t.FIRE_DROPPED, 0)

    # Resume
    s.reg_write(t.CTRL, 0)
    s.reg_read(t.STATUS, 0, t.STATUS_FREEZING | t.STATUS_FROZEN)
    s(f"wait_packets {FREEZE_AFTER + 2}")
    s.reg_read(t.FIRE_REFUSED, FIRES - FREEZE_AFTER - 1)
    s.write(work / "script.txt")

    expected = [dict(period=p, line=l, generation=1,
                     outcome="complete" if k <= FREEZE_AFTER else "absent")
                for k, (p, l) in enumerate(fires)]
    expected.append(dict(period=resume[0], line=resume[1], generation=1))
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=expected)


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
