import numpy as np

import toplib as t

CHANNELS = 128
SAMPLES = 8192
DISCARD = 511
PRI = 8704  # 68 blocks, no spare slot
LINES = 4
FIRST = 100
STALL_SEED = 12


def taps():
    # Linear chirp matched filter, 512 taps
    n = np.arange(512)
    chirp = np.sin(2 * np.pi * (0.08 * n + 0.15 * n * n / 1024)) * np.hanning(512)
    return chirp[::-1] * 1.5 / np.abs(np.fft.fft(chirp, 512)).max()


def prepare(work):
    bank = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1,
                       partitions=4, discard=DISCARD, taps=taps(), nco_step=10240)
    fires = [(FIRST + PRI * k, k % 4) for k in range(LINES)]
    codes = t.random_adc(FIRST + PRI * LINES + 3000, CHANNELS, seed=31, spread=600)
    bank.output_shift = t.fit_output_shift(bank, codes, fires[:1])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, t.IRQ_LINE_DROP | t.IRQ_OVERRUN)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s(f"sink 60 {STALL_SEED}")
    s("adc adc.txt")
    for period, line in fires:
        s.fire(period, line)
    s(f"wait_packets {LINES}")
    s.reg_read(t.FIRE_DROPPED, 0)
    s.reg_read(t.LINES_DROPPED, 0)
    s.reg_read(t.IRQ_RAW, 0, t.IRQ_LINE_DROP | t.IRQ_OVERRUN)
    s.write(work / "script.txt")
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=1, dropped_before=0)
                         for p, l in fires])


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    complete = [p for p in checker.packets if not p.dropped]
    samples = sum(len(p.iq) for p in complete)
    figures = [f"{len(complete)} of {LINES} lines complete, {samples} output samples of "
               f"{LINES * SAMPLES // 2} at N = {SAMPLES}, PRI = {PRI}, decimation 2, "
               f"{CHANNELS} channels, 512 taps"]
    log = (work / "log.txt")
    if log.exists():
        figures += [line for line in log.read_text().splitlines() if line.startswith("sink:")]
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
