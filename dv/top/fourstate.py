import toplib as t
import selftest
from lbf_model import bank as banks

CHANNELS = 16
FIRE = 100


def shadow(offset):
    return banks.SHADOW_BASE + 4 * offset


def scan_word(row, word):
    """Word of a scan RAM row, which holds bank words 4 row to 4 row + 3."""
    return shadow(banks.SCAN_OFS + 4 * row + word)


def spectrum_word(partition, k):
    """Partition of a spectrum RAM row, which holds the four partitions of bin k."""
    return shadow(banks.SPEC_OFS + banks.FFT_LEN * partition + k)


def strobed(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


# CASES
def post(work):
    """The power-on self-test from an unknown start, then shadow reads and writes of RAM rows
    that were never written."""
    s = t.Script()
    s("sink 0 1")
    selftest.passed(s, CHANNELS)

    # Never written, so undefined: only the response is checked
    s.reg_read(scan_word(1023, 1), 0, 0)
    s.reg_read(spectrum_word(3, 200), 0, 0)

    # One word of a row whose other words were never written, then a second one
    writes = [(scan_word(100, 2), 0x5A3C96E1), (spectrum_word(1, 77), 0x8001_7FFF),
              (scan_word(100, 3), 0x0F1E2D3C), (spectrum_word(2, 77), 0x1234_EDCB)]
    for address, value in writes:
        s.reg_write(address, value)
    for address, value in writes:
        s.reg_read(address, value)

    # Some strobes only, so the other bytes of the word stay undefined
    for address, value, strobe in ((scan_word(200, 1), 0xA5C3_3CA5, 0x5),
                                   (spectrum_word(2, 150), 0x6B2D_94E7, 0xA)):
        s(f"apb_write {address:05x} {value:08x} {strobe:x}")
        s.reg_read(address, value, strobed(strobe))
    s.write(work / "script.txt")
    selftest.idle_expect(work, CHANNELS)
    return ["power-on self-test, then shadow accesses to scan rows 100, 200 and 1023 and "
            "spectrum bins 77, 150 and 200, none written before"]


def line(work):
    """A line on a bank loaded one word at a time from reset, so that the first write of
    every RAM row meets three words never written."""
    bank = t.scan_bank(CHANNELS, num_lines=4, num_samples=256, decimation=1)
    codes = t.random_adc(FIRE + 2500, CHANNELS, seed=61, spread=1000)
    bank.output_shift = t.fit_output_shift(bank, codes, [(FIRE, 0)])
    run = t.SingleBank(work, CHANNELS, bank, codes)
    run.start([(FIRE, 0)], "60 3")
    run.finish(packets=1)
    return [f"{len(bank.words())} bank words loaded, line 0 fired in period {FIRE}"]


CASES = {
    "top_four_state_post": post,
    "top_four_state_line": line,
}


def prepare(work):
    report = CASES[work.name](work)
    (work / "report.txt").write_text("\n".join(report) + "\n")


def check(work):
    print((work / "report.txt").read_text(), end="")
    checker = t.Checker(work)
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
