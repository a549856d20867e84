import toplib as t

CHANNELS = 16
START_DEPTH_MIN = 32  # u11.1, 16 samples
WORD = t.banks.SHADOW_BASE + 4 * (t.banks.BREG_OFS + t.banks.BREG_START_DEPTH)
IRQ_COMMIT_ABORT = 1 << 3


def prepare(work):
    bank = t.scan_bank(CHANNELS, num_lines=2, num_samples=512, decimation=1)
    bank.start_depth = START_DEPTH_MIN
    fires = [(100, 0), (1500, 1)]
    codes = t.random_adc(3200, CHANNELS, seed=21, spread=1000)
    bank.output_shift = t.fit_output_shift(bank, codes, fires)
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, 0x7FF)
    s("load_bank bank_a.txt")
    held = START_DEPTH_MIN

    def refused(value, strobe=0xF):
        s(f"apb_expect_error {WORD:05x} {value:08x} {strobe:x}")
        s.reg_read(WORD, held)

    def accepted(value, strobe=0xF):
        nonlocal held
        s(f"apb_write {WORD:05x} {value:08x} {strobe:x}")
        mask = sum(0xFF << (8 * i) for i in range(4) if strobe >> i & 1)
        held = (held & ~mask) | (value & mask)
        s.reg_read(WORD, held)

    # Bits 11:0 below the minimum, whatever the reserved bits
    s.reg_read(WORD, held)
    refused(START_DEPTH_MIN - 1)
    refused(0)
    refused(0xFFFFF000 | (START_DEPTH_MIN - 1))
    accepted(START_DEPTH_MIN)
    accepted(0xABCDE000 | START_DEPTH_MIN)
    refused(0xABCDE000 | 1)

    # Byte strobes: both low bytes or nothing
    refused(0x00000100, 0x1)
    refused(0x00000100, 0x2)
    refused(0xFFFF0000, 0xC)
    refused(0x00000100, 0x0)
    refused(0x12340100, 0xD)
    refused(0x12340100, 0xE)
    accepted(0x12345FFF, 0x3)
    accepted(0x00560000 | START_DEPTH_MIN, 0x7)
    accepted(START_DEPTH_MIN, 0x3)
    accepted(START_DEPTH_MIN, 0xF)
    assert held == START_DEPTH_MIN

    # A refused write during the CRC check neither aborts nor enters the check
    s.reg_write(t.CRC_EXPECTED, bank.crc())
    s.reg_write(t.CTRL, t.CTRL_COMMIT)
    refused(START_DEPTH_MIN - 2)
    refused(0x00000040, 0x1)
    s.poll(t.GENERATION, 1, 0xFFFF)
    s.reg_read(t.CRC_COMPUTED, bank.crc())
    s.reg_read(t.IRQ_RAW, t.IRQ_COMMIT_DONE, t.IRQ_COMMIT_DONE | t.IRQ_CRC_FAIL | IRQ_COMMIT_ABORT)

    # Lines at the minimum depth match the model
    s("sink 100 1")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)
    s(f"wait_packets {len(fires)}")
    s.reg_read(t.TRACKING_FAULTS, 0)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=1) for p, l in fires])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
