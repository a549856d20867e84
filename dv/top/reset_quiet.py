import re

import toplib as t

QUIET = 1000  # cycles after the reset with every input still and no strobe
FIRE = 100
PARAMS = 0x004
MASKED_TAPS = 0x03C
SELFTEST_STATUS = 0x058
SELFTEST_SIGNATURE = 0x05C
DEAD_MASK = 0x080
LANE_OFFSET = 0x100
RAMP_FAIL = 0x300
RAMP_ERRORS = 0x400
ALL_IRQS = 0x7FF


def channels(name):
    found = re.fullmatch(r"top_reset_quiet_(\d+)(_.*)?", name)
    if not found:
        raise SystemExit(f"{name}: no channel count in the test name")
    return int(found.group(1))


def reset_values(s, num_channels):
    """The registers at their reset values, read while the time base is still unlocked."""
    for offset, value in ((t.ID, t.ID_VALUE), (PARAMS, 0x400 | num_channels), (t.CTRL, 0),
                          (t.STATUS, 0), (t.GENERATION, 0), (t.CRC_EXPECTED, 0),
                          (t.CRC_COMPUTED, 0), (t.LAST_DROP, 0), (t.IRQ_RAW, 0),
                          (t.IRQ_ENABLE, 0), (t.IRQ_STATUS, 0), (t.FIRE_REFUSED, 0),
                          (t.FIRE_DROPPED, 0), (t.LINES_DROPPED, 0), (MASKED_TAPS, 0),
                          (t.TRACKING_FAULTS, 0), (t.CASCADE, 0), (t.CAS_LATE, 0),
                          (t.CAS_MISMATCH, 0), (t.CAS_STALE, 0), (t.CAS_OVERFLOW, 0),
                          (SELFTEST_STATUS, 0), (SELFTEST_SIGNATURE, 0)):
        s.reg_read(offset, value)
    words = (num_channels + 31) // 32
    for offset in (DEAD_MASK, DEAD_MASK + 4 * (words - 1), RAMP_FAIL,
                   RAMP_FAIL + 4 * (words - 1), LANE_OFFSET, LANE_OFFSET + 4 * (num_channels - 1),
                   RAMP_ERRORS, RAMP_ERRORS + 4 * (num_channels - 1)):
        s.reg_read(offset, 0)


def prepare(work):
    num_channels = channels(work.name)
    bank = t.scan_bank(num_channels, num_lines=4, num_samples=256, decimation=1)
    codes = t.random_adc(FIRE + 2500, num_channels, seed=53, spread=1000)
    bank.output_shift = t.fit_output_shift(bank, codes, [(FIRE, 0)])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    # Quiet start with no strobe, access or fire
    s = t.Script()
    s(f"expect_idle {QUIET}")
    reset_values(s, num_channels)

    # Late strobe, locked without a strobe error
    s("strobe on")
    s("wait 100")
    s.reg_read(t.STATUS, 0)
    s.reg_read(t.IRQ_RAW, 0)

    # One line after the late lock
    s.reg_write(t.IRQ_ENABLE, ALL_IRQS)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 60 3")
    s("adc adc.txt")
    s.fire(FIRE, 0)
    s("wait_packets 1")
    s.reg_read(t.FIRE_REFUSED, 0)
    s.reg_read(t.FIRE_DROPPED, 0)
    s.reg_read(t.LINES_DROPPED, 0)
    s.reg_read(t.STATUS, t.STATUS_BANK_VALID | t.STATUS_ACTIVE_BANK)
    s.reg_read(t.IRQ_RAW, 0)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=num_channels, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[dict(period=FIRE, line=0, generation=1, dropped_before=0)])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()

    # The strobe must have been off through the quiet cycles
    locks = []
    for _, _, text in t.log_notes(work):
        found = re.fullmatch(r"first strobe after reset in release cycle \+ (\d+)", text)
        if found:
            locks.append(int(found.group(1)))
    if len(locks) != 1:
        checker.error(f"{len(locks)} time-base locks in tb.log, expected 1")
    elif locks[0] <= QUIET:
        checker.error(f"first strobe in release cycle + {locks[0]}, inside the quiet window "
                      f"of {QUIET} cycles (+strobe_off missing?)")
    figures = [f"first strobe in release cycle + {locks[0]}"] if locks else []
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
